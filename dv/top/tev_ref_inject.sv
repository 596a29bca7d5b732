`timescale 1ns / 1ps

// Reference model of the pattern injector lanes. For a link in self-test it makes the
// words the lane plays, from the model's expected event of the link and the INJ_CTRL
// and PATTERN values written over APB, and the main model takes them in place of the
// link port. The words of a section are exact. Their timing is exact from the start of
// a section, which is the cycle after the close before it or, with that close earlier,
// the cycle after SELF_TEST is written. The copy that the receiver must hold is not
// waited for, so tests keep played sections clear of link deadlines and of L2 rejects.
module tev_ref_inject
  import tev_pkg::*;
  import tev_tb_pkg::*;
#(
    parameter int unsigned NumLinks = 12
) (
    input logic     clk,
    input logic     rst_n,
    input apb_req_t apb_req,
    input apb_rsp_t apb_rsp
);

  localparam logic [15:0] InjCtrlBase = 16'h0280;
  localparam logic [15:0] PatternBase = 16'h4000;
  localparam int unsigned PatternWords = 256;

  inj_ctl_t control_of[NumLinks];
  logic [15:0] pattern[NumLinks][PatternWords];
  bit pattern_written[NumLinks][PatternWords];

  // LANES
  bit playing[NumLinks];
  int played_id[NumLinks];  // model event of the last section started
  link_in_t words[NumLinks][$];
  link_in_t lane_out[NumLinks];
  int sections_played[NumLinks];
  inj_ctl_t section_control[NumLinks];
  int unwritten_plays;  // payload words taken from a pattern word never written

  function automatic link_in_t word_of(bit ctrl, logic [15:0] data, bit code_err = 0);
    return '{valid: 1'b1, ctrl: ctrl, code_err: code_err, data: data};
  endfunction

  task automatic start_section(int link, int id);
    inj_ctl_t control;
    evt_cnt_t evt;
    bc_cnt_t bc;
    logic [3:0] bad;
    control = control_of[link];
    section_control[link] = control;
    evt = tb_top.u_model.events[id].evt;
    bc = tb_top.u_model.aligned_bc(id, link);
    bad = control.bad_header ? 4'hF : 4'h0;
    words[link].delete();

    // the fields are sampled in the cycle before the HEADER
    words[link].push_back('0);
    words[link].push_back(word_of(1, {4'h1, bad, evt[23:16]}));
    words[link].push_back(word_of(0, evt[15:0]));
    words[link].push_back(word_of(0, {bad, bc}));
    for (int index = 0; index < int'(control.length); index++) begin
      if (!pattern_written[link][index%PatternWords]) unwritten_plays++;
      words[link].push_back(word_of(
                            0, pattern[link][index%PatternWords], control.code_err && index == 0));
      repeat (control.idle) words[link].push_back(word_of(1, 16'h0000));
    end
    if (!control.drop_end) begin
      words[link].push_back(word_of(1, EndWord));
      words[link].push_back(word_of(1, EndWord));
    end
    playing[link]   = 1;
    played_id[link] = id;
    sections_played[link]++;
  endtask

  // The expected event is the link's from the cycle after the close before it, as the
  // header check counts that close
  function automatic bit expected_now(int link);
    if (!tb_top.u_model.lk_since_close[link]) return 1;
    return tb_top.u_model.lk_since[link] < tb_top.u_model.cycle;
  endfunction

  // MODEL HOOKS
  // Called once a model cycle before the links take their words
  task automatic step();
    int id;
    bit waiting;
    for (int link = 0; link < int'(NumLinks); link++) begin
      waiting = tb_top.u_model.lk_queue[link].size() > 0 && expected_now(link);
      if (!playing[link] && control_of[link].self_test && waiting) begin
        id = tb_top.u_model.lk_queue[link][0];
        if (id != played_id[link] && !tb_top.u_model.deadline_due(link)) start_section(link, id);
      end
      if (playing[link]) begin
        lane_out[link] = words[link].pop_front();
        if (words[link].size() == 0) playing[link] = 0;
      end else if (control_of[link].self_test) begin
        lane_out[link] = '0;
      end else begin
        lane_out[link] = tb_top.link_in[link];
      end
    end
  endtask

  function automatic link_in_t word(int link, link_in_t port_word);
    return lane_out[link];
  endfunction

  // Called at the end of a model cycle with the APB transfer of that cycle
  task automatic apb_cycle();
    logic [15:0] addr;
    int link;
    addr = apb_req.paddr;
    if (!(apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready)) return;
    if (tb_top.u_model.write_refused(addr, apb_req.pwdata, apb_req.pstrb)) return;
    if (addr >= InjCtrlBase && addr < InjCtrlBase + 4 * NumLinks) begin
      control_of[(addr-InjCtrlBase)>>2] = inj_ctl_t'(apb_req.pwdata[$bits(inj_ctl_t)-1:0]);
    end
    if (addr >= PatternBase && addr < PatternBase + 16'h0400 * NumLinks) begin
      link = (addr - PatternBase) >> 10;
      pattern[link][addr[9:2]] = apb_req.pwdata[15:0];
      pattern_written[link][addr[9:2]] = 1;
    end
  endtask

  task automatic clear_lanes();
    for (int link = 0; link < int'(NumLinks); link++) begin
      playing[link]   = 0;
      played_id[link] = -1;
      words[link].delete();
    end
  endtask

  // PREDICTIONS
  function automatic logic [31:0] inj_ctrl_value(int link);
    return 32'(control_of[link]);
  endfunction

  function automatic logic [31:0] pattern_value(int link, int index);
    return {16'h0, pattern[link][index]};
  endfunction

  always @(negedge rst_n) begin
    for (int link = 0; link < int'(NumLinks); link++) control_of[link] = '0;
    clear_lanes();
  end

  initial begin
    for (int link = 0; link < int'(NumLinks); link++) begin
      control_of[link] = '0;
      sections_played[link] = 0;
      lane_out[link] = '0;
      unwritten_plays = 0;
      for (int index = 0; index < int'(PatternWords); index++) begin
        pattern[link][index] = '0;
        pattern_written[link][index] = 0;
      end
    end
    clear_lanes();
  end

endmodule
