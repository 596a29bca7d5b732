`timescale 1ns / 1ps

module tev_scoreboard
  import tev_pkg::*;
  import tev_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  int next_fragment;
  int compared;
  int aborted;
  evt_cnt_t aborted_evts[$];
  int skipped_at_reset;
  int errors;
  string first_error;
  realtime first_error_time;

  // FIELDS CHECKED AGAINST THE FRAGMENT'S OWN HEADER
  int header_checked;  // fragments whose header words were checked
  int length_checked;  // length fields of links in the mask
  int end_checked;
  int crc_checked;  // CRC words recomputed over the payload of the fragment

  // SIZE STATISTICS FROM THE FRAGMENT HEADERS
  longint payload_bytes;
  longint spec_pages;  // pages of the stored sections by the formula of the specification
  longint fragment_words_total;

  task automatic report(string message);
    if (errors == 0) begin
      first_error = message;
      first_error_time = $realtime;
    end
    errors++;
    $display("ERROR %t: scoreboard: %s", $time, message);
  endtask

  // Name of a word position in a fragment laid out like the expected one
  function automatic string word_name(ref logic [31:0] words[$], input int index);
    int position;
    int length;
    link_mask_t mask;
    if (index < 0) return "?";
    if (index >= int'(words.size()) - 3 && index < int'(words.size()))
      return $sformatf("T%0d", index - (int'(words.size()) - 3));
    if (index < int'(HeaderWords)) return $sformatf("H%0d", index);
    mask = words[2][27:16];
    position = HeaderWords;
    for (int link = 0; link < 12; link++) begin
      if (!mask[link]) continue;
      length = words[8+link][11:0];
      if (index < position + (length + 1) / 2)
        return $sformatf("link %0d payload word %0d", link, index - position);
      if (index == position + (length + 1) / 2) return $sformatf("link %0d END word", link);
      if (index == position + (length + 1) / 2 + 1) return $sformatf("link %0d CRC word", link);
      position += (length + 1) / 2 + 2;
    end
    return "beyond the expected layout";
  endfunction

  function automatic logic [31:0] fragment_crc(ref logic [31:0] words[$], input int count);
    logic [31:0] crc;
    crc = '1;
    for (int index = 0; index < count; index++) crc = crc_full(crc, words[index]);
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  task automatic size_statistics(ref logic [31:0] words[$]);
    link_mask_t mask;
    int length;
    if (words.size() < HeaderWords) return;
    mask = words[2][27:16];
    for (int link = 0; link < 12; link++) begin
      if (!mask[link]) continue;
      length = words[8+link][11:0];
      payload_bytes += 2 * length;
      spec_pages += section_pages(length);
    end
    fragment_words_total += words.size();
  endtask

  // The layout of a complete fragment read from its own header, independent of the
  // model: constant and reserved fields, lengths within the cap, each link's END word
  // and its CRC word recomputed over the payload sent, the pad of an odd length, the
  // word count and an empty CRC mismatch mask. Returns "" if it holds.
  function automatic string layout_error(ref logic [31:0] words[$], input bit count_fields);
    int count;
    int position;
    int length;
    link_mask_t mask;
    logic [31:0] crc;
    logic [31:0] word;
    count = words.size();
    if (count < int'(HeaderWords + TrailerWords))
      return $sformatf("%0d words, shorter than a fragment", count);
    if (words[0][31:4] !== {8'hA5, 4'h1, 4'h0, 8'd20, 4'h0})
      return $sformatf("H0 %08h, expected A510_14 with the cluster", words[0]);
    if (words[0][3:0] == 0 || words[0][3:0] > 8) return $sformatf("H0 cluster %0d", words[0][3:0]);
    if (words[1][31:28] !== 4'h0) return $sformatf("H1 trigger status %02h", words[1][31:24]);
    if (words[2][31:28] !== 4'h0 || words[2][15:12] !== 4'h0)
      return $sformatf("H2 %08h has reserved bits set", words[2]);
    if (words[7][31:4] !== 28'h0) return $sformatf("H7 %08h has reserved bits set", words[7]);
    mask = words[2][27:16];
    position = HeaderWords;
    for (int link = 0; link < 12; link++) begin
      word = words[8+link];
      if (!mask[link]) begin
        if (word !== 32'h0)
          return $sformatf("H%0d %08h for link %0d outside the mask", 8 + link, word, link);
        continue;
      end
      length = word[11:0];
      if (word[23:12] !== 12'h0 || length > int'(2048))
        return $sformatf("H%0d %08h for link %0d", 8 + link, word, link);
      if (count_fields) length_checked++;
      if (position + (length + 1) / 2 + 2 > count - int'(TrailerWords))
        return $sformatf("link %0d section of %0d words runs into the trailer", link, length);
      crc = '1;
      for (int pair = 0; pair < (length + 1) / 2; pair++) begin
        word = words[position+pair];
        crc  = crc_half(crc, word[15:0]);
        if (2 * pair + 1 < length) crc = crc_half(crc, word[31:16]);
        else if (word[31:16] !== 16'h0)
          return $sformatf("link %0d pad of word %0d is %04h", link, pair, word[31:16]);
      end
      position += (length + 1) / 2;
      if (words[position] !== EndPairWord)
        return $sformatf("link %0d END word %08h at word %0d", link, words[position], position);
      if (count_fields) end_checked++;
      crc = crc_half(crc_half(crc, EndWord), EndWord) ^ 32'hFFFF_FFFF;
      if (words[position+1] !== crc)
        return $sformatf(
            "link %0d CRC word %08h at word %0d, the payload sent gives %08h",
            link,
            words[position+1],
            position + 1,
            crc
        );
      if (count_fields) crc_checked++;
      position += 2;
    end
    if (position != count - int'(TrailerWords))
      return $sformatf("%0d words between the last section and the trailer", count - 3 - position);
    if (words[count-3] !== {8'h5A, 7'h0, 1'b0, 16'(count)})
      return $sformatf("T0 %08h, expected %08h", words[count-3], {8'h5A, 7'h0, 1'b0, 16'(count)});
    if (words[count-2] !== 32'h0) return $sformatf("T1 %08h with no memory error", words[count-2]);
    if (words[count-1] !== fragment_crc(words, count - 1))
      return $sformatf("T2 %08h, expected %08h", words[count-1], fragment_crc(words, count - 1));
    if (count_fields) header_checked++;
    return "";
  endfunction

  // The first word that differs from the model's fragment, "" if every word matches
  function automatic string model_error(ref logic [31:0] seen[$], ref logic [31:0] expected[$]);
    for (int index = 0; index < int'(seen.size()) && index < int'(expected.size()); index++) begin
      if (seen[index] !== expected[index])
        return $sformatf(
            "word %0d (%s) expected %08h seen %08h",
            index,
            word_name(
                expected, index
            ),
            expected[index],
            seen[index]
        );
    end
    if (seen.size() != expected.size())
      return $sformatf("%0d words, expected %0d", seen.size(), expected.size());
    return "";
  endfunction

  // An abort trailer after a prefix of the model's fragment
  function automatic string abort_error(ref logic [31:0] seen[$], ref logic [31:0] expected[$]);
    int count;
    int sent;
    count = seen.size();
    sent  = count - 3;
    if (sent > int'(expected.size()) - 3)
      return $sformatf("aborted after %0d words, longer than the event", sent);
    for (int index = 0; index < sent; index++) begin
      if (seen[index] !== expected[index])
        return $sformatf(
            "aborted, word %0d (%s) expected %08h seen %08h",
            index,
            word_name(
                expected, index
            ),
            expected[index],
            seen[index]
        );
    end
    if (seen[count-3] !== {8'h5A, 7'h0, 1'b1, 16'(count)})
      return $sformatf(
          "abort trailer T0 expected %08h seen %08h", {8'h5A, 7'h0, 1'b1, 16'(count)}, seen[count-3]
      );
    if (seen[count-2] !== 32'h0)
      return $sformatf("abort trailer T1 %08h, expected zero", seen[count-2]);
    if (seen[count-1] !== fragment_crc(seen, count - 1))
      return $sformatf(
          "abort trailer CRC expected %08h seen %08h", fragment_crc(seen, count - 1), seen[count-1]
      );
    return "";
  endfunction

  task automatic compare(int number, ref logic [31:0] seen[$], input int id);
    logic [31:0] expected[$];
    logic [31:0] trailer;
    string message;
    int count;
    expected = tb_top.u_model.exp_words[id];
    count = seen.size();
    compared++;
    if (count < 3) begin
      report($sformatf("fragment %0d (evt %06h): only %0d words", number, expected[1][23:0], count
             ));
      return;
    end
    trailer = seen[count-3];

    // ABORTED FRAGMENT
    if (trailer[31:24] == 8'h5A && trailer[16]) begin
      if (tb_top.u_model.builder_resets <= aborted)
        report($sformatf(
               "fragment %0d (evt %06h): abort trailer without a builder reset",
               number,
               expected[1][23:0]
               ));
      else if (!tb_top.u_model.cut_allowed.exists(id))
        report($sformatf(
               "fragment %0d (evt %06h): abort trailer, but its readout had not started when the builder reset acted",
               number,
               expected[1][23:0]
               ));
      aborted++;
      aborted_evts.push_back(expected[1][23:0]);
      message = abort_error(seen, expected);
      if (message != "")
        report($sformatf("fragment %0d (evt %06h): %s", number, expected[1][23:0], message));
      return;
    end

    message = model_error(seen, expected);
    if (message != "")
      report($sformatf("fragment %0d (evt %06h): %s", number, expected[1][23:0], message));
    message = layout_error(seen, 1);
    if (message != "")
      report($sformatf("fragment %0d (evt %06h) layout: %s", number, expected[1][23:0], message));
    size_statistics(seen);
  endtask

  // Both checks must find a change of one bit in any word of a fragment, so every
  // header field, length, END word and CRC word is compared. The model's fragment of
  // the given id is changed one word and one bit (0, 15 or 31) at a time. The layout
  // check sees a change of any word at least through the fragment CRC.
  task automatic self_test(int id, output int missed, output int tried);
    logic [31:0] expected[$];
    logic [31:0] changed[$];
    int bit_index;
    expected = tb_top.u_model.exp_words[id];
    missed = 0;
    tried = 0;
    if (layout_error(expected, 0) != "") begin
      report($sformatf(
             "self test: the model's fragment fails the layout check: %s", layout_error(expected, 0)
             ));
      missed++;
    end
    for (int index = 0; index < int'(expected.size()); index++) begin
      for (int trial = 0; trial < 3; trial++) begin
        bit_index = 15 * trial + (trial == 2 ? 1 : 0);
        changed = expected;
        changed[index][bit_index] = ~changed[index][bit_index];
        tried++;
        if (model_error(changed, expected) == "" || layout_error(changed, 0) == "") begin
          missed++;
          report($sformatf(
                 "self test: a change of bit %0d of %s is not seen",
                 bit_index,
                 word_name(
                     expected, index
                 )
                 ));
        end
      end
    end
  endtask

  // A fragment whose event counter is not the next expected one is reported once as
  // extra, or the expected fragments before its event as missing, so that one lost
  // or added fragment does not fail every later comparison.
  typedef enum int {
    ResyncCompare,
    ResyncSkipped,
    ResyncWait
  } resync_e;

  task automatic resynchronize(ref logic [31:0] seen[$], output resync_e action);
    int position;
    int id;
    logic [31:0] expected[$];
    action = ResyncCompare;
    if (seen.size() < 2) return;
    position = -1;
    foreach (tb_top.u_model.exp_ids[index]) begin
      id = tb_top.u_model.exp_ids[index];
      if (position < 0 && tb_top.u_model.exp_words[id][1][23:0] == seen[1][23:0]) position = index;
    end
    if (position == 0) return;
    if (position < 0) begin
      // not expected yet: wait if the model may still publish it, else it is extra
      if (tb_top.u_model.order.size() > 0) begin
        action = ResyncWait;
        return;
      end
      report($sformatf(
             "fragment %0d (evt %06h): the model expects no such fragment (next expected evt %06h)",
             next_fragment,
             seen[1][23:0],
             tb_top.u_model.exp_words[tb_top.u_model.exp_ids[0]][1][23:0]
             ));
      tb_top.u_sink.fragments.delete(next_fragment);
      next_fragment++;
      action = ResyncSkipped;
      return;
    end
    for (int index = 0; index < position; index++) begin
      id = tb_top.u_model.exp_ids.pop_front();
      expected = tb_top.u_model.exp_words[id];
      report($sformatf(
             "fragment for evt %06h missing: the design sent evt %06h after evt %06h's predecessor",
             expected[1][23:0],
             seen[1][23:0],
             expected[1][23:0]
             ));
      tb_top.u_model.exp_words.delete(id);
    end
  endtask

  // Compare on the falling edge, after the sink and the model have sampled
  always @(negedge clk) begin
    logic [31:0] seen[$];
    int id;
    resync_e action;
    if (!rst_n) begin
      skipped_at_reset += tb_top.u_sink.fragments_done - next_fragment;
      next_fragment = tb_top.u_sink.fragments_done;
    end else begin
      while (next_fragment < tb_top.u_sink.fragments_done && tb_top.u_model.exp_ids.size() > 0) begin
        seen = tb_top.u_sink.fragments[next_fragment];
        resynchronize(seen, action);
        if (action == ResyncWait || tb_top.u_model.exp_ids.size() == 0) break;
        if (action == ResyncSkipped) continue;
        id = tb_top.u_model.exp_ids.pop_front();
        compare(next_fragment, seen, id);
        tb_top.u_sink.fragments.delete(next_fragment);
        tb_top.u_model.exp_words.delete(id);
        next_fragment++;
      end
    end
  end

  initial begin
    next_fragment = 0;
    compared = 0;
    aborted = 0;
    skipped_at_reset = 0;
    errors = 0;
    first_error = "";
    header_checked = 0;
    length_checked = 0;
    end_checked = 0;
    crc_checked = 0;
    payload_bytes = 0;
    spec_pages = 0;
    fragment_words_total = 0;
  end

endmodule
