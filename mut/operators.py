#!/usr/bin/env python3
import re
import sys


def replace_first(pattern, repl):
    def apply(line):
        return re.sub(pattern, repl, line, count=1)

    return apply


def invert_condition(line):
    match = re.search(r"\bif \(", line)
    if not match:
        return line
    depth = 0
    for pos in range(match.end() - 1, len(line)):
        depth += {"(": 1, ")": -1}.get(line[pos], 0)
        if depth == 0:
            inner = line[match.end():pos]
            return line[:match.end()] + "!(" + inner + ")" + line[pos:]
    return line


def stuck_condition(value):
    # The whole condition of an if is replaced by a constant.
    def apply(line):
        match = re.search(r"\bif \(", line)
        if not match:
            return line
        depth = 0
        for pos in range(match.end() - 1, len(line)):
            depth += {"(": 1, ")": -1}.get(line[pos], 0)
            if depth == 0:
                return line[:match.end()] + value + line[pos:]
        return line

    return apply


def swap_le_comparison(line):
    # A first " <= " after a plain left-hand side is the nonblocking assignment.
    start = 0
    if re.match(r"^[\w\[\]\.:+\-' ]+ <= ", line) and not line.startswith(("if ", "else")):
        start = line.index(" <= ") + 4
    pos = line.find(" <= ", start)
    return line if pos < 0 else line[:pos] + " < " + line[pos + 4:]


def swap_ternary_arms(line):
    match = re.match(r"^(.*? \? )(.*)$", line)
    if not match or line.count(" ? ") != 1 or not line.endswith(";"):
        return line
    head, tail = match.group(1), match.group(2)[:-1]
    depth = 0
    for pos, char in enumerate(tail):
        depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(char, 0)
        if depth == 0 and tail.startswith(" : ", pos):
            return head + tail[pos + 3:] + " : " + tail[:pos] + ";"
    return line


def invert_copy(line):
    # A plain copy "x <= y;", "x = y;" or "return y;" gets an inverted value.
    match = re.match(r"^(return |assign [^=]+ = |[^=<>!]+ <= |[^=<>!]+ = )(.+);$", line)
    if not match or line.startswith(("if ", "else", "end")):
        return line
    value = match.group(2)
    if not re.fullmatch(r"[A-Za-z_][\w.]*(\[[^\]]*\][\w.]*)*", value):
        return line
    return match.group(1) + "~" + value + ";"


def tie_input(value):
    # An input port connection ".port (expression)," is tied to a constant.
    def apply(line):
        match = re.match(r"^(\.\w+\s*\()(.+)(\),?)$", line)
        if not match or not re.match(r"[A-Za-z_]", match.group(2)):
            return line
        return match.group(1) + value + match.group(3)

    return apply


OPERATORS = [
    ("invert condition", invert_condition),
    ("condition stuck at 1", stuck_condition("1'b1")),
    ("condition stuck at 0", stuck_condition("1'b0")),
    ("== to !=", replace_first(r" == ", " != ")),
    ("!= to ==", replace_first(r" != ", " == ")),
    ("&& to ||", replace_first(r" && ", " || ")),
    ("|| to &&", replace_first(r" \|\| ", " && ")),
    ("< to <=", replace_first(r" < ", " <= ")),
    ("<= to <", swap_le_comparison),
    ("> to >=", replace_first(r" > ", " >= ")),
    (">= to >", replace_first(r" >= ", " > ")),
    ("+ to -", replace_first(r" \+ ", " - ")),
    ("- to +", replace_first(r" - ", " + ")),
    ("flip bit constant", replace_first(r"1'b[01]|(?<![\w'])'[01]",
                                        lambda m: m.group(0)[:-1] + ("0" if m.group(0)[-1] == "1" else "1"))),
    # A 1 that ends the upper bound of a range ("[Width-1:0]") is left alone, because
    # a range one bit wider is cut back by the assignment and changes nothing.
    ("constant 1 to 0", replace_first(r"(?<![\w'.$])1(?![\w'.:])", "0")),
    ("swap ?: arms", swap_ternary_arms),
    ("drop negation", replace_first(r"!(?!=)|~(?![\^&|])", "")),
    ("& to |", replace_first(r" & ", " | ")),
    ("| to &", replace_first(r" \| ", " & ")),
    ("^ to |", replace_first(r" \^ ", " | ")),
    ("invert copied value", invert_copy),
    ("tie input to '0", tie_input("'0")),
    ("tie input to '1", tie_input("'1")),
]

text = sys.stdin.read().strip()
for name, operator in OPERATORS:
    mutated = operator(text)
    if mutated != text:
        print(f"{name}\t{mutated}")
