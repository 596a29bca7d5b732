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


OPERATORS = [
    ("invert condition", invert_condition),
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
    ("constant 1 to 0", replace_first(r"(?<![\w'.$])1(?![\w'.])", "0")),
    ("swap ?: arms", swap_ternary_arms),
    ("drop negation", replace_first(r"!(?!=)|~(?![\^&|])", "")),
    ("& to |", replace_first(r" & ", " | ")),
    ("| to &", replace_first(r" \| ", " & ")),
    ("^ to |", replace_first(r" \^ ", " | ")),
]

text = sys.stdin.read().strip()
for name, operator in OPERATORS:
    mutated = operator(text)
    if mutated != text:
        print(f"{name}\t{mutated}")
