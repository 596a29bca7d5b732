`timescale 1ns / 1ps

package tev_tb_pkg;

  import tev_pkg::*;

  // REGISTER MAP
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegVersion = 16'h004;
  localparam logic [15:0] RegCtrl = 16'h008;
  localparam logic [15:0] RegCmd = 16'h00C;
  localparam logic [15:0] RegLinkReset = 16'h010;
  localparam logic [15:0] RegLinkEn = 16'h014;
  localparam logic [15:0] RegOrbitLen = 16'h018;
  localparam logic [15:0] RegL1Window = 16'h01C;
  localparam logic [15:0] RegL1Timeout = 16'h020;
  localparam logic [15:0] RegL2Window = 16'h024;
  localparam logic [15:0] RegL2Timeout = 16'h028;
  localparam logic [15:0] RegLinkTimeout = 16'h02C;
  localparam logic [15:0] RegReactionTime = 16'h030;
  localparam logic [15:0] RegReserve = 16'h034;
  localparam logic [15:0] RegHaltMask = 16'h038;
  localparam logic [15:0] RegStatus = 16'h040;
  localparam logic [15:0] RegSlots = 16'h044;
  localparam logic [15:0] RegPages = 16'h048;
  localparam logic [15:0] RegIrqStatus = 16'h04C;
  localparam logic [15:0] RegIrqEnable = 16'h050;
  localparam logic [15:0] RegDtTotal = 16'h060;
  localparam logic [15:0] RegDtSlot = 16'h064;
  localparam logic [15:0] RegDtPage = 16'h068;
  localparam logic [15:0] RegDtHalt = 16'h06C;
  localparam logic [15:0] RegDtForced = 16'h070;
  localparam logic [15:0] RegDtRecovery = 16'h074;
  localparam logic [15:0] RegRunCycles = 16'h078;
  localparam logic [15:0] RegL0WhileBusy = 16'h07C;
  localparam logic [15:0] RegAcqLast = 16'h080;
  localparam logic [15:0] RegAcqMax = 16'h084;
  localparam logic [15:0] RegRdoLast = 16'h088;
  localparam logic [15:0] RegRdoMax = 16'h08C;
  localparam logic [15:0] RegEventsRead = 16'h090;
  localparam logic [15:0] RegEventsDiscarded = 16'h094;
  localparam logic [15:0] RegViolCount = 16'h100;
  localparam logic [15:0] RegLinkCap = 16'h200;
  localparam logic [15:0] RegBcOffset = 16'h240;
  localparam logic [15:0] RegLinkErr = 16'h300;

  // CTRL, CMD, STATUS AND IRQ BITS
  localparam int unsigned CtrlRunEn = 0;
  localparam int unsigned CtrlForceBusy = 1;
  localparam int unsigned CmdHaltClear = 0;
  localparam int unsigned CmdBuilderReset = 1;
  localparam int unsigned CmdCounterClear = 2;
  localparam int unsigned StatusFillDone = 0;
  localparam int unsigned StatusRunIdle = 1;
  localparam int unsigned StatusHalted = 2;
  localparam int unsigned StatusBusy = 3;
  localparam int unsigned StatusBuilderIdle = 9;
  localparam int unsigned StatusBuilderResetActive = 10;
  localparam int unsigned IrqViolation = 0;
  localparam int unsigned IrqLinkError = 1;
  localparam int unsigned IrqHalt = 2;
  localparam int unsigned IrqBuilderResetDone = 3;
  localparam int unsigned IrqLinkResetDone = 4;

  // RESET VALUES
  localparam logic [31:0] IdValue = 32'h5445_5642;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int unsigned DefaultOrbitLen = 3564;
  localparam int unsigned DefaultCap = 1024;
  localparam int unsigned DefaultL1Max = 400;
  localparam int unsigned DefaultL1Timeout = 520;
  localparam int unsigned DefaultL2Max = 1600;
  localparam int unsigned DefaultL2Timeout = 4000;
  localparam int unsigned DefaultLinkTimeout = 2000;
  localparam int unsigned DefaultReaction = 40;
  localparam int unsigned DefaultSlotReserve = 1;
  localparam int unsigned DefaultPageReserve = 108;  // one claim at the default cap

  // TIMING OF THE SPECIFICATION
  localparam int unsigned FillCycles = 514;  // first cycle out of reset to FILL_DONE
  localparam int unsigned RunClearCycles = 520;  // access phase of the write to D

  // FRAGMENT LAYOUT
  localparam int unsigned HeaderWords = 20;
  localparam int unsigned TrailerWords = 3;
  localparam int unsigned PageWords = 128;  // 16-bit words per page
  localparam int unsigned CloseLineWords = 4;  // line 0 of the first page of a section
  localparam int unsigned FirstPageWords = PageWords - CloseLineWords;
  localparam int unsigned LinkSparePages = 4;
  localparam logic [31:0] EndPairWord = 32'h2000_2000;

  // CRC-32 (IEEE 802.3, reflected)
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;

  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] value);
    logic [31:0] next;
    next = crc ^ {24'h0, value};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[0] ? ((next >> 1) ^ CrcPoly) : (next >> 1);
    end
    return next;
  endfunction

  // Running value, initial 32'hFFFF_FFFF, final exclusive or left to the caller
  function automatic logic [31:0] crc_half(logic [31:0] crc, logic [15:0] word);
    return crc_byte(crc_byte(crc, word[7:0]), word[15:8]);
  endfunction

  function automatic logic [31:0] crc_full(logic [31:0] crc, logic [31:0] word);
    return crc_half(crc_half(crc, word[15:0]), word[31:16]);
  endfunction

  // Pages of a section of the given payload words, with its close line
  function automatic int unsigned section_pages(int unsigned words);
    if (words == 0) return 0;
    return (words + CloseLineWords + PageWords - 1) / PageWords;
  endfunction

  function automatic int unsigned claim_pages(int unsigned cap);
    return (cap + CloseLineWords + PageWords - 1) / PageWords;
  endfunction

  localparam int unsigned DefaultClaim = MaxLinks * ((DefaultCap + CloseLineWords + PageWords - 1) / PageWords);

  function automatic int unsigned fragment_words(int unsigned lengths[12], link_mask_t mask);
    int unsigned total;
    total = HeaderWords + TrailerWords;
    for (int link = 0; link < 12; link++) begin
      if (mask[link]) total += (lengths[link] + 1) / 2 + 2;
    end
    return total;
  endfunction

  // DEAD TIME OF ONE STAGE
  // Random arrival and constant processing time, total buffers including the event
  // being processed. Multi-Event Buffering and Local Event Building for the ALICE
  // TRD, 3.1, equations 3.1, 3.9 and 3.10 (whose N counts the buffers beside the
  // event being processed, 7.5.1).
  function automatic real dead_time_rnd_const(real workload, int unsigned buffers);
    real sum;
    real base;
    real term;
    int unsigned waiting;
    if (buffers <= 1) return workload / (1.0 + workload);
    waiting = buffers - 1;
    base = -workload * $exp(-workload);
    sum = 0.0;
    for (int j = 0; j < int'(waiting); j++) begin
      term = 1.0;
      for (int k = 1; k <= j; k++) term = term * real'(int'(waiting) - j) * base / real'(k);
      sum += term;
    end
    sum = sum * $exp(real'(waiting) * workload);
    return 1.0 - sum / (1.0 + workload * sum);
  endfunction

endpackage
