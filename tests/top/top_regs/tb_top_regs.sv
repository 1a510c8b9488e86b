// Top-level test of the register map: reset values, RW/RO/WO/W1C, WSTRB,
// every SLVERR case (unmapped, reserved table word, RO and STATE writes,
// partial-strobe table write, time command while the crossing is busy, time
// or divisor out of range), the fuzzy commit check (COMMIT_ERR) and a good
// commit (FZ_ACTIVE equals the staging set).
`timescale 1ps / 1ps

module tb_top_regs;
  `include "tb_top_common.svh"

  logic [31:0] fz_def[30];
  logic [31:0] sense_def[2][8];
  logic [31:0] sense_mask[8];
  int n_slverr_cases = 0;
  int n_busy_rejects = 0;
  int n_commit_err = 0;
  int n_late_fail = 0;

  // A failed check that does not stop the test, so that the checks after it
  // still run; the test fails at the end.
  task automatic check_go_on(input bit cond, input string msg);
    n_checks++;
    if (!cond) begin
      n_late_fail++;
      $display("FAIL %s @%0t ps (seed %0d)", msg, $time, seed);
    end
  endtask

  function automatic logic [31:0] pk(input logic [15:0] hi, input logic [15:0] lo);
    return {hi, lo};
  endfunction

  // Defaults from the fuzzy chapter's tables.
  task automatic build_defaults();
    int bp[2][5] [4];
    int t [5][4];
    int o [5][4];
    t[0][0] = -32768;
    t[0][1] = -32768;
    t[0][2] = 5120;
    t[0][3] = 6144;
    t[1][0] = 5120;
    t[1][1] = 6144;
    t[1][2] = 6144;
    t[1][3] = 6656;
    t[2][0] = 6144;
    t[2][1] = 6656;
    t[2][2] = 6656;
    t[2][3] = 7168;
    t[3][0] = 6656;
    t[3][1] = 7168;
    t[3][2] = 7168;
    t[3][3] = 7680;
    t[4][0] = 7168;
    t[4][1] = 7680;
    t[4][2] = 32767;
    t[4][3] = 32767;
    o[0][0] = -32768;
    o[0][1] = -32768;
    o[0][2] = 410;
    o[0][3] = 819;
    o[1][0] = 410;
    o[1][1] = 819;
    o[1][2] = 819;
    o[1][3] = 1229;
    o[2][0] = 819;
    o[2][1] = 1229;
    o[2][2] = 1229;
    o[2][3] = 1638;
    o[3][0] = 1229;
    o[3][1] = 1638;
    o[3][2] = 1638;
    o[3][3] = 2048;
    o[4][0] = 1638;
    o[4][1] = 2048;
    o[4][2] = 32767;
    o[4][3] = 32767;
    for (int s = 0; s < 5; s++) begin
      fz_def[2*s]      = pk(16'(t[s][1]), 16'(t[s][0]));
      fz_def[2*s+1]    = pk(16'(t[s][3]), 16'(t[s][2]));
      fz_def[10+2*s]   = pk(16'(o[s][1]), 16'(o[s][0]));
      fz_def[10+2*s+1] = pk(16'(o[s][3]), 16'(o[s][2]));
    end
    // Rule rows: nibble o = {enable, consequent}; reference rule-base table.
    fz_def[20] = 32'h0008_8888;  // TVL: FVL everywhere
    fz_def[21] = 32'h0009_9998;  // TL : FVL FL FL FL FL
    fz_def[22] = 32'h000A_AA98;  // TME: FVL FL FME FME FME
    fz_def[23] = 32'h000B_BA98;  // TH : FVL FL FME FH FH
    fz_def[24] = 32'h000C_BA98;  // TVH: FVL FL FME FH FVH
    fz_def[25] = 18204;
    fz_def[26] = 21845;
    fz_def[27] = 25486;
    fz_def[28] = 29127;
    fz_def[29] = 32768;
    // Sensor blocks (sensing chapter default calibration).
    sense_def[0][0] = 0;
    sense_def[0][1] = {4'd0, 12'd4079, 4'd0, 12'd16};
    sense_def[0][2] = 0;
    sense_def[0][3] = 200;
    sense_def[0][4] = 26880;
    sense_def[0][5] = 32'h0000_D300;  // -11520
    sense_def[0][6] = {16'd0, 8'd16, 5'd0, 3'd1};
    sense_def[0][7] = 4_000_000;
    sense_def[1][0] = 1;
    sense_def[1][1] = {4'd0, 12'd4079, 4'd0, 12'd16};
    sense_def[1][2] = 620;
    sense_def[1][3] = 200;
    sense_def[1][4] = 3379;
    sense_def[1][5] = 32'h0000_FE00;  // -512
    sense_def[1][6] = {16'd0, 8'd16, 5'd0, 3'd1};
    sense_def[1][7] = 4_000_000;
    sense_mask[0] = 32'h0000_0007;
    sense_mask[1] = 32'h0FFF_0FFF;
    sense_mask[2] = 32'h0000_0FFF;
    sense_mask[3] = 32'h0000_0FFF;
    sense_mask[4] = 32'h0000_FFFF;
    sense_mask[5] = 32'h0000_FFFF;
    sense_mask[6] = 32'h0000_FF07;
    sense_mask[7] = 32'hFFFF_FFFF;
  endtask

  function automatic logic [31:0] fz_mask(input int w);
    if (w < 20) return 32'hFFFF_FFFF;
    if (w < 25) return 32'h000F_FFFF;
    return 32'h0000_FFFF;
  endfunction

  function automatic logic [31:0] strb_merge(input logic [31:0] old, input logic [31:0] nw,
                                             input logic [3:0] strb);
    logic [31:0] r;
    for (int b = 0; b < 4; b++) r[8*b+:8] = strb[b] ? nw[8*b+:8] : old[8*b+:8];
    return r;
  endfunction

  task automatic expect_slverr_wr(input logic [12:0] addr, input logic [31:0] data,
                                  input logic [3:0] strb, input string what);
    wr_expect(addr, data, strb, RESP_SLVERR, what);
    n_slverr_cases++;
  endtask

  task automatic expect_slverr_rd(input logic [12:0] addr, input string what);
    rd_expect_resp(addr, RESP_SLVERR, what);
    n_slverr_cases++;
  endtask

  task automatic wait_commit_done();
    logic [31:0] st;
    int n;
    n = 0;
    do begin
      rd(REG_STATUS, st);
      n++;
      if (n > 1000) fail("STATUS.COMMIT_PEND stuck");
    end while (st[ST_COMMIT_PEND]);
  endtask

  logic [31:0] stage[30];

  // use_stage = 0: compare with the defaults, 1: with stage[].
  task automatic check_active(input bit use_stage, input string what);
    for (int w = 0; w < 30; w++)
      chk_rd(13'(REG_FZ_ACTIVE + 4 * w), use_stage ? stage[w] : fz_def[w], 32'hFFFF_FFFF, $sformatf(
             "%s: FZ_ACTIVE word %0d", what, w));
  endtask

  task automatic write_stage(input bit use_stage);
    for (int w = 0; w < 30; w++)
      wr(13'(REG_FZ_STAGE + 4 * w), (use_stage ? stage[w] : fz_def[w]) & fz_mask(w));
  endtask

  task automatic clear_irq();
    wr(REG_IRQ_STATUS, 32'hFF);
  endtask

  initial begin
    logic [31:0] d, st, v, exp, cur;
    logic [1:0] resp;
    u_clk.watchdog_limit = 3_000_000;
    build_defaults();
    power_on_reset();

    // ------------------------------------------------------------ reset values
    chk_rd(REG_ID, 32'h4645_4544, 32'hFFFF_FFFF, "reset ID");
    chk_rd(REG_VERSION, 32'h0001_0000, 32'hFFFF_FFFF, "reset VERSION");
    chk_rd(REG_CTRL, 0, 32'hFFFF_FFFF, "reset CTRL");
    // SAFE_ACTIVE = 1 (inputs not healthy after reset); SCAN_BUSY not checked.
    chk_rd(REG_STATUS, 32'h0000_0008, ~(32'h1 << ST_SCAN_BUSY), "reset STATUS");
    // SAFE_FEED IRQ may be set by safe_active rising after reset.
    chk_rd(REG_IRQ_STATUS, 0, ~(32'h1 << IRQ_SAFE_FEED), "reset IRQ_STATUS");
    chk_rd(REG_IRQ_ENABLE, 0, 32'hFFFF_FFFF, "reset IRQ_ENABLE");
    chk_rd(REG_TIME_SET, 0, 32'hFFFF_FFFF, "reset TIME_SET");
    chk_rd(REG_PRESCALE, 50_000_000, 32'hFFFF_FFFF, "reset PRESCALE");
    chk_rd(REG_TIME_NOW, 0, 32'hFFFF_FFFF, "reset TIME_NOW");
    for (int i = 0; i < 7; i++)
    chk_rd(13'(REG_SKIP_CNT0 + 4 * i), 0, 32'hFFFF_FFFF, $sformatf("reset SKIP_CNT[%0d]", i));
    chk_rd(REG_OVERRUN_CNT, 0, 32'hFFFF_FFFF, "reset OVERRUN_CNT");
    // The post-scrub scan may still be running: the specification bounds it
    // by SCAN_CYCLES_MAX core cycles from its start, so read after that.
    wait_core(SCAN_CYCLES_MAX);
    rd(REG_SCAN_CNT, d);
    check_go_on(d >= 1 && d < 8, $sformatf("SCAN_CNT after reset = %0d (the post-scrub scan)", d));
    chk_rd(REG_OTHER_CNT, 0, 32'hFFFF_FFFF, "reset OTHER_CNT");
    chk_rd(REG_INFER_CNT, 0, 32'hFFFF_FFFF, "reset INFER_CNT");
    chk_rd(REG_CNT_CLEAR, 0, 32'hFFFF_FFFF, "CNT_CLEAR reads 0");
    for (int i = 0; i < 2; i++)
    for (int w = 0; w < 8; w++)
    chk_rd(sense_addr(i, 5'(4 * w)), sense_def[i][w], 32'hFFFF_FFFF, $sformatf(
           "reset SENSE[%0d] word %0d", i, w));
    chk_rd(REG_SENSE_VALUE, 0, 32'hFFFF_0000, "reset SENSE_VALUE[0] healthy = 0");
    chk_rd(REG_SENSE_VALUE + 4, 0, 32'hFFFF_0000, "reset SENSE_VALUE[1] healthy = 0");
    chk_rd(REG_SENSE_CAUSE, 0, 32'hFFFF_FFFF, "reset SENSE_CAUSE");
    for (int w = 0; w < 30; w++) begin
      chk_rd(13'(REG_FZ_STAGE + 4 * w), fz_def[w], 32'hFFFF_FFFF, $sformatf(
             "reset FZ_STAGE word %0d", w));
      chk_rd(13'(REG_FZ_ACTIVE + 4 * w), fz_def[w], 32'hFFFF_FFFF, $sformatf(
             "reset FZ_ACTIVE word %0d", w));
    end
    chk_rd(REG_FZ_COMMIT, 0, 32'hFFFF_FFFF, "FZ_COMMIT reads 0");
    chk_rd(REG_SAFE_FEED, 18204, 32'hFFFF_FFFF, "reset SAFE_FEED");
    chk_rd(REG_FZ_RESULT, 0, 32'hFFFF_0000, "reset FZ_RESULT valid/fired");
    chk_rd(REG_FP_IN_USE, 32'h0001_471C, 32'hFFFF_FFFF, "reset FP_IN_USE = {1, SAFE_FEED}");
    chk_rd(REG_OUT_MODE, 0, 32'hFFFF_FFFF, "reset OUT_MODE");
    chk_rd(REG_OUT_SAFE, 0, 32'hFFFF_FFFF, "reset OUT_SAFE");
    chk_rd(REG_OUT_STATE, 0, 32'hFFFF_FFFF, "reset OUT_STATE");
    for (int n = 0; n < 256; n += 51)
    for (int w = 0; w < 3; w++)
    chk_rd(tbl_addr(n, w), 0, 32'hFFFF_FFFF, $sformatf("table entry %0d word %0d after scrub", n, w
           ));
    check(feed_en == 0 && irq == 0 && time_valid_out == 0 && safe_active_out == 1, $sformatf(
          "outputs after reset: feed_en %b irq %b time_valid %b safe_active %b",
          feed_en,
          irq,
          time_valid_out,
          safe_active_out
          ));
    // Address bits 1..0 are ignored.
    chk_rd(13'h001, 32'h4645_4544, 32'hFFFF_FFFF, "ID at 0x001");
    chk_rd(13'h006, 32'h0001_0000, 32'hFFFF_FFFF, "VERSION at 0x006");
    $display("reset values: checked");

    // ------------------------------------------------------------ RW registers
    for (int k = 0; k < 4; k++) begin
      v = {u_axil.rnd(32'hFFFF_FFFF)};
      wr(REG_CTRL, v);
      chk_rd(REG_CTRL, v & 32'h1, 32'hFFFF_FFFF, "CTRL RW");
      v = u_axil.rnd(32'hFFFF_FFFF);
      wr(REG_IRQ_ENABLE, v);
      chk_rd(REG_IRQ_ENABLE, v & 32'hFF, 32'hFFFF_FFFF, "IRQ_ENABLE RW");
      for (int i = 0; i < 2; i++)
      for (int w = 0; w < 8; w++) begin
        v = u_axil.rnd(32'hFFFF_FFFF);
        if (w == 7) v = v | 32'h8000_0000;  // keep STALE large
        wr(sense_addr(i, 5'(4 * w)), v);
        chk_rd(sense_addr(i, 5'(4 * w)), v & sense_mask[w], 32'hFFFF_FFFF, $sformatf(
               "SENSE[%0d] word %0d RW", i, w));
      end
      for (int w = 0; w < 30; w++) begin
        v = u_axil.rnd(32'hFFFF_FFFF);
        wr(13'(REG_FZ_STAGE + 4 * w), v);
        chk_rd(13'(REG_FZ_STAGE + 4 * w), v & fz_mask(w), 32'hFFFF_FFFF, $sformatf(
               "FZ_STAGE word %0d RW", w));
      end
      v = u_axil.rnd(32'hFFFF_FFFF);
      wr(REG_OUT_MODE, v);
      chk_rd(REG_OUT_MODE, v & 32'hFFFF, 32'hFFFF_FFFF, "OUT_MODE RW");
      cur = v;
      v   = u_axil.rnd(32'hFFFF_FFFF);
      wr(REG_OUT_SAFE, v);
      chk_rd(REG_OUT_SAFE, v & 32'hFF, 32'hFFFF_FFFF, "OUT_SAFE RW");
      // Outputs (time not valid): AUTO -> safe level, ON -> 1, OFF/3 -> 0.
      wait_core(8);
      for (int o = 0; o < 8; o++) begin
        bit e;
        case (cur[2*o+:2])
          2'd0: e = v[o];
          2'd1: e = 1'b1;
          default: e = 1'b0;
        endcase
        check(feed_en[o] == e, $sformatf(
              "o_feed_en[%0d] = %0d, mode %0d safe %0d", o, feed_en[o], cur[2*o+:2], v[o]));
      end
      chk_rd(REG_OUT_STATE, {24'd0, feed_en}, 32'h0000_00FF, "OUT_STATE[7:0] = o_feed_en");
    end
    // SAFE_FEED stores min(value, 32768).
    wr(REG_SAFE_FEED, 100);
    chk_rd(REG_SAFE_FEED, 100, 32'hFFFF_FFFF, "SAFE_FEED 100");
    chk_rd(REG_FP_IN_USE, 32'h0001_0064, 32'hFFFF_FFFF, "FP_IN_USE follows SAFE_FEED (live)");
    wr(REG_SAFE_FEED, 32768);
    chk_rd(REG_SAFE_FEED, 32768, 32'hFFFF_FFFF, "SAFE_FEED 32768");
    wr(REG_SAFE_FEED, 32769);
    chk_rd(REG_SAFE_FEED, 32768, 32'hFFFF_FFFF, "SAFE_FEED 32769 stores 32768");
    wr(REG_SAFE_FEED, 32'h0000_FFFF);
    chk_rd(REG_SAFE_FEED, 32768, 32'hFFFF_FFFF, "SAFE_FEED 0xFFFF stores 32768");
    // WSTRB on SAFE_FEED: the unstrobed byte keeps its value; a strobe on
    // the reserved bytes only changes nothing.
    wr(REG_SAFE_FEED, 32'h0000_1234);
    wr_strb(REG_SAFE_FEED, 32'hFFFF_5600, 4'b0010);
    chk_rd(REG_SAFE_FEED, 32'h0000_5634, 32'hFFFF_FFFF, "SAFE_FEED WSTRB 0010");
    wr_strb(REG_SAFE_FEED, 32'hFFFF_FFFF, 4'b1100);
    chk_rd(REG_SAFE_FEED, 32'h0000_5634, 32'hFFFF_FFFF, "SAFE_FEED WSTRB 1100 (reserved bytes)");
    wr(REG_SAFE_FEED, 18204);
    // Restore defaults.
    wr(REG_CTRL, 0);
    wr(REG_IRQ_ENABLE, 0);
    wr(REG_OUT_MODE, 0);
    wr(REG_OUT_SAFE, 0);
    for (int i = 0; i < 2; i++)
    for (int w = 0; w < 8; w++) wr(sense_addr(i, 5'(4 * w)), sense_def[i][w]);
    write_stage(0);
    // Table words are full 32-bit RW (bits 31..29 are stored for validation).
    for (int k = 0; k < 12; k++) begin
      int n;
      logic [31:0] a, b;
      n = u_axil.rnd(256);
      a = u_axil.rnd(32'hFFFF_FFFF);
      b = u_axil.rnd(32'hFFFF_FFFF);
      wr(tbl_addr(n, 0), a);
      wr(tbl_addr(n, 1), b);
      chk_rd(tbl_addr(n, 0), a, 32'hFFFF_FFFF, $sformatf("table %0d ON RW", n));
      chk_rd(tbl_addr(n, 1), b, 32'hFFFF_FFFF, $sformatf("table %0d OFF RW", n));
      chk_rd(tbl_addr(n, 2), 0, 32'hFFFF_FFFF, $sformatf("table %0d STATE after write", n));
    end
    $display("RW: checked");

    // ------------------------------------------------------------ WSTRB
    cur = 32'hFFFF_FFFF;
    wr(sense_addr(0, SENSE_STALE), cur);
    for (int s = 0; s < 16; s++) begin
      v = u_axil.rnd(32'hFFFF_FFFF);
      wr_strb(sense_addr(0, SENSE_STALE), v, 4'(s));
      cur = strb_merge(cur, v, 4'(s));
      chk_rd(sense_addr(0, SENSE_STALE), cur, 32'hFFFF_FFFF, $sformatf("STALE WSTRB %b", 4'(s)));
    end
    wr(sense_addr(0, SENSE_STALE), sense_def[0][7]);
    cur = 0;
    for (int s = 0; s < 16; s++) begin
      v = u_axil.rnd(32'hFFFF_FFFF);
      wr_strb(REG_FZ_STAGE + 13'd4, v, 4'(s));
      cur = strb_merge((s == 0) ? fz_def[1] : cur, v, 4'(s));
      chk_rd(REG_FZ_STAGE + 13'd4, cur, 32'hFFFF_FFFF, $sformatf("FZ_STAGE WSTRB %b", 4'(s)));
    end
    wr(REG_FZ_STAGE + 13'd4, fz_def[1]);
    wr(REG_OUT_MODE, 32'h0000_5555);
    wr_strb(REG_OUT_MODE, 32'h0000_AAAA, 4'b0010);
    chk_rd(REG_OUT_MODE, 32'h0000_AA55, 32'hFFFF_FFFF, "OUT_MODE WSTRB 0010");
    wr_strb(REG_OUT_MODE, 32'h0000_0000, 4'b1100);
    chk_rd(REG_OUT_MODE, 32'h0000_AA55, 32'hFFFF_FFFF, "OUT_MODE WSTRB 1100 (no field)");
    wr(REG_OUT_MODE, 0);
    wr_strb(REG_CTRL, 32'h1, 4'b0000);
    chk_rd(REG_CTRL, 0, 32'hFFFF_FFFF, "CTRL WSTRB 0000");
    wr_strb(REG_IRQ_ENABLE, 32'hFF, 4'b1110);
    chk_rd(REG_IRQ_ENABLE, 0, 32'hFFFF_FFFF, "IRQ_ENABLE WSTRB 1110");
    $display("WSTRB: checked");

    // ------------------------------------------------------------ RO / WO
    expect_slverr_wr(REG_ID, 32'h0, 4'hF, "RO ID");
    chk_rd(REG_ID, 32'h4645_4544, 32'hFFFF_FFFF, "ID after RO write");
    expect_slverr_wr(REG_VERSION, 32'h0, 4'hF, "RO VERSION");
    chk_rd(REG_VERSION, 32'h0001_0000, 32'hFFFF_FFFF, "VERSION after RO write");
    expect_slverr_wr(REG_STATUS, 32'hFFFF_FFFF, 4'hF, "RO STATUS");
    expect_slverr_wr(REG_TIME_NOW, 32'hFFFF_FFFF, 4'hF, "RO TIME_NOW");
    chk_rd(REG_TIME_NOW, 0, 32'hFFFF_FFFF, "TIME_NOW after RO write");
    for (int i = 0; i < 7; i++)
    expect_slverr_wr(13'(REG_SKIP_CNT0 + 4 * i), 1, 4'hF, "RO SKIP_CNT");
    expect_slverr_wr(REG_OVERRUN_CNT, 1, 4'hF, "RO OVERRUN_CNT");
    expect_slverr_wr(REG_SCAN_CNT, 0, 4'hF, "RO SCAN_CNT");
    expect_slverr_wr(REG_OTHER_CNT, 5, 4'hF, "RO OTHER_CNT");
    chk_rd(REG_OTHER_CNT, 0, 32'hFFFF_FFFF, "OTHER_CNT after RO write");
    expect_slverr_wr(REG_INFER_CNT, 5, 4'hF, "RO INFER_CNT");
    expect_slverr_wr(REG_SENSE_VALUE, 32'h1FFFF, 4'hF, "RO SENSE_VALUE[0]");
    expect_slverr_wr(REG_SENSE_VALUE + 4, 32'h1FFFF, 4'hF, "RO SENSE_VALUE[1]");
    expect_slverr_wr(REG_FZ_RESULT, 32'h3FFFF, 4'hF, "RO FZ_RESULT");
    expect_slverr_wr(REG_FP_IN_USE, 32'h0, 4'hF, "RO FP_IN_USE");
    chk_rd(REG_FP_IN_USE, 32'h0001_471C, 32'hFFFF_FFFF, "FP_IN_USE after RO write");
    expect_slverr_wr(REG_FZ_ACTIVE, 32'h0, 4'hF, "RO FZ_ACTIVE word 0");
    expect_slverr_wr(REG_FZ_ACTIVE + 13'h74, 32'h0, 4'hF, "RO FZ_ACTIVE word 29");
    check_active(0, "after RO writes");
    expect_slverr_wr(REG_OUT_STATE, 32'hFFFF, 4'hF, "RO OUT_STATE");
    chk_rd(REG_FZ_COMMIT, 0, 32'hFFFF_FFFF, "WO FZ_COMMIT reads 0");
    chk_rd(REG_CNT_CLEAR, 0, 32'hFFFF_FFFF, "WO CNT_CLEAR reads 0");

    // ------------------------------------------------------------ unmapped
    begin
      logic [12:0] gaps[24];
      gaps[0]  = 13'h018;
      gaps[1]  = 13'h01C;
      gaps[2]  = 13'h02C;
      gaps[3]  = 13'h034;
      gaps[4]  = 13'h03C;
      gaps[5]  = 13'h070;
      gaps[6]  = 13'h0A0;
      gaps[7]  = 13'h0FC;
      gaps[8]  = 13'h14C;
      gaps[9]  = 13'h180;
      gaps[10] = 13'h1FC;
      gaps[11] = 13'h278;
      gaps[12] = 13'h27C;
      gaps[13] = 13'h290;
      gaps[14] = 13'h2FC;
      gaps[15] = 13'h378;
      gaps[16] = 13'h3FC;
      gaps[17] = 13'h40C;
      gaps[18] = 13'h410;
      gaps[19] = 13'h800;
      gaps[20] = 13'hFFC;
      gaps[21] = 13'h0C4;
      gaps[22] = 13'h2A0;
      gaps[23] = 13'h500;
      for (int g = 0; g < 24; g++) begin
        expect_slverr_rd(gaps[g], $sformatf("unmapped read 0x%03h", gaps[g]));
        expect_slverr_wr(gaps[g], 32'hFFFF_FFFF, 4'hF, $sformatf("unmapped write 0x%03h", gaps[g]));
      end
      // No state changed by the refused writes.
      chk_rd(REG_CTRL, 0, 32'hFFFF_FFFF, "CTRL after unmapped writes");
      chk_rd(REG_IRQ_ENABLE, 0, 32'hFFFF_FFFF, "IRQ_ENABLE after unmapped writes");
      chk_rd(REG_OUT_MODE, 0, 32'hFFFF_FFFF, "OUT_MODE after unmapped writes");
      chk_rd(REG_SAFE_FEED, 18204, 32'hFFFF_FFFF, "SAFE_FEED after unmapped writes");
    end

    // ------------------------------------------------------------ table SLVERR
    for (int k = 0; k < 4; k++) begin
      int n;
      n = (k == 0) ? 0 : (k == 1) ? 255 : u_axil.rnd(256);
      expect_slverr_rd(tbl_addr(n, 3), $sformatf("reserved word entry %0d read", n));
      expect_slverr_wr(tbl_addr(n, 3), 32'h1234_5678, 4'hF, $sformatf(
                       "reserved word entry %0d write", n));
      wr(tbl_addr(n, 0), 32'h0200_0000 | (n << 6));
      expect_slverr_wr(tbl_addr(n, 2), 32'h8000_0001, 4'hF, $sformatf("STATE write entry %0d", n));
      chk_rd(tbl_addr(n, 2), 0, 32'hFFFF_FFFF, $sformatf("STATE entry %0d after refused write", n));
      for (int s = 1; s < 15; s++) begin
        expect_slverr_wr(tbl_addr(n, 0), 32'hDEAD_BEEF, 4'(s), $sformatf(
                         "partial-strobe ON write entry %0d strb %b", n, 4'(s)));
        expect_slverr_wr(tbl_addr(n, 1), 32'hDEAD_BEEF, 4'(s), $sformatf(
                         "partial-strobe OFF write entry %0d strb %b", n, 4'(s)));
      end
      expect_slverr_wr(tbl_addr(n, 0), 32'hDEAD_BEEF, 4'h0, "zero-strobe ON write");
      expect_slverr_wr(tbl_addr(n, 1), 32'hDEAD_BEEF, 4'h0, "zero-strobe OFF write");
      chk_rd(tbl_addr(n, 0), 32'h0200_0000 | (n << 6), 32'hFFFF_FFFF, $sformatf(
             "ON entry %0d unchanged by refused writes", n));
      chk_rd(tbl_addr(n, 1), 0, 32'hFFFF_FFFF, $sformatf(
             "OFF entry %0d unchanged by refused writes", n));
      wr(tbl_addr(n, 0), 0);
      wr(tbl_addr(n, 1), 0);
    end
    $display("table SLVERR: checked");

    // ------------------------------------------------------------ commands
    clear_irq();
    // Out of range.
    wait_cmd_idle();
    expect_slverr_wr(REG_TIME_SET, {15'd0, 5'd24, 6'd0, 6'd0}, 4'hF, "TIME_SET hour 24");
    expect_slverr_wr(REG_TIME_SET, {15'd0, 5'd31, 6'd59, 6'd59}, 4'hF, "TIME_SET hour 31");
    expect_slverr_wr(REG_TIME_SET, {15'd0, 5'd3, 6'd60, 6'd0}, 4'hF, "TIME_SET minute 60");
    expect_slverr_wr(REG_TIME_SET, {15'd0, 5'd3, 6'd10, 6'd60}, 4'hF, "TIME_SET second 60");
    expect_slverr_wr(REG_TIME_SET, {15'd0, 5'd3, 6'd63, 6'd63}, 4'hF, "TIME_SET minute/second 63");
    expect_slverr_wr(REG_PRESCALE, 0, 4'hF, "PRESCALE 0");
    chk_rd(REG_TIME_SET, 0, 32'hFFFF_FFFF, "TIME_SET unchanged by refused writes");
    chk_rd(REG_PRESCALE, 50_000_000, 32'hFFFF_FFFF, "PRESCALE unchanged by refused write");
    wait_ns(500);
    chk_rd(REG_TIME_NOW, 0, 32'hFFFF_FFFF, "TIME_NOW unchanged by refused writes");
    chk_rd(REG_STATUS, 0, 32'h3, "time still not set");
    // Busy: two TIME_SET writes back to back; the second is refused.
    wait_cmd_idle();
    u_axil.max_valid_dly = 0;
    u_axil.max_ready_dly = 0;
    wr(REG_TIME_SET, {15'd0, sod2tod(12 * 3600 + 34 * 60 + 56)});
    wr_resp(REG_TIME_SET, {15'd0, sod2tod(1 * 3600 + 2 * 60 + 3)}, 4'hF, resp);
    rd(REG_IRQ_STATUS, st);
    check(resp == RESP_SLVERR, $sformatf(
          "second back-to-back TIME_SET answered %b (expected SLVERR)", resp));
    check(st[IRQ_CMD_ERR], $sformatf(
          "CMD_ERR not set by the refused TIME_SET: IRQ_STATUS 0x%02h", st));
    n_busy_rejects++;
    n_slverr_cases++;
    chk_rd(REG_TIME_SET, {15'd0, sod2tod(12 * 3600 + 34 * 60 + 56)}, 32'hFFFF_FFFF,
           "TIME_SET keeps the accepted value");
    // PRESCALE right after TIME_SET: also busy.
    wait_cmd_idle();
    clear_irq();
    wr(REG_TIME_SET, {15'd0, sod2tod(12 * 3600 + 34 * 60 + 56)});
    wr_resp(REG_PRESCALE, 77, 4'hF, resp);
    rd(REG_STATUS, st);
    rd(REG_IRQ_STATUS, v);
    check(resp == RESP_SLVERR, $sformatf("PRESCALE while busy answered %b (expected SLVERR)", resp
          ));
    check(v[IRQ_CMD_ERR], "CMD_ERR not set by the refused PRESCALE");
    n_busy_rejects++;
    n_slverr_cases++;
    chk_rd(REG_PRESCALE, 50_000_000, 32'hFFFF_FFFF, "PRESCALE unchanged by refused write");
    // IRQ: o_irq = |(IRQ_STATUS & IRQ_ENABLE).
    wr(REG_IRQ_ENABLE, 32'h1 << IRQ_CMD_ERR);
    wait_core(6);
    check(irq == 1'b1, "o_irq not set with CMD_ERR enabled");
    wr(REG_IRQ_ENABLE, 32'h1 << IRQ_COMMIT_ERR);
    wait_core(6);
    check(irq == 1'b0, "o_irq set with CMD_ERR disabled");
    wr(REG_IRQ_ENABLE, 32'h1 << IRQ_CMD_ERR);
    // W1C with strobe 0 keeps the bit; a 0 write keeps it; a 1 clears it.
    wr_strb(REG_IRQ_STATUS, 32'hFF, 4'b1110);
    chk_rd(REG_IRQ_STATUS, 32'h1 << IRQ_CMD_ERR, 32'h1 << IRQ_CMD_ERR,
           "W1C strobe 0 keeps CMD_ERR");
    wr(REG_IRQ_STATUS, ~(32'h1 << IRQ_CMD_ERR));
    chk_rd(REG_IRQ_STATUS, 32'h1 << IRQ_CMD_ERR, 32'h1 << IRQ_CMD_ERR, "W1C 0 keeps CMD_ERR");
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_CMD_ERR);
    chk_rd(REG_IRQ_STATUS, 0, 32'h1 << IRQ_CMD_ERR, "W1C 1 clears CMD_ERR");
    wait_core(6);
    check(irq == 1'b0, "o_irq still set after W1C");
    wr(REG_IRQ_ENABLE, 0);
    // The accepted TIME_SET reached the timebase (frozen at the default divisor).
    wait_cmd_idle();
    wait_ns(400);
    chk_rd(REG_TIME_NOW, {1'b1, 1'b1, 13'd0, sod2tod(12 * 3600 + 34 * 60 + 56)}, 32'hFFFF_FFFF,
           "TIME_NOW after TIME_SET");
    chk_rd(REG_STATUS, 32'h3, 32'h7, "STATUS TIME_VALID, TIME_SET, not busy");
    check(time_valid_out == 1'b1, "o_time_valid not 1 with time set");
    // WSTRB on TIME_SET: byte 0 only (minute[1:0], second) replaces 12:34:56
    // by 12:34:05; the merged value is the command.
    wait_cmd_idle();
    wr_strb(REG_TIME_SET, 32'hFFFF_FF85, 4'b0001);
    chk_rd(REG_TIME_SET, {15'd0, sod2tod(12 * 3600 + 34 * 60 + 5)}, 32'hFFFF_FFFF,
           "TIME_SET after a byte-0 write");
    wait_cmd_idle();
    wait_ns(400);
    chk_rd(REG_TIME_NOW, {1'b1, 1'b1, 13'd0, sod2tod(12 * 3600 + 34 * 60 + 5)}, 32'hFFFF_FFFF,
           "TIME_NOW after a byte-0 TIME_SET write");
    // Reserved bits of TIME_SET and PRESCALE ignore writes and read 0.
    wait_cmd_idle();
    wr(REG_TIME_SET, 32'hFFFE_0000 | {15'd0, sod2tod(1 * 3600 + 2 * 60 + 3)});
    chk_rd(REG_TIME_SET, {15'd0, sod2tod(1 * 3600 + 2 * 60 + 3)}, 32'hFFFF_FFFF,
           "TIME_SET reserved bits read 0");
    wait_cmd_idle();
    wr(REG_PRESCALE, 32'hFC00_0000 | 32'd50_000_000);
    chk_rd(REG_PRESCALE, 50_000_000, 32'hFFFF_FFFF, "PRESCALE reserved bits read 0");
    wait_cmd_idle();
    wait_ns(400);
    chk_rd(REG_TIME_NOW, {1'b1, 1'b1, 13'd0, sod2tod(1 * 3600 + 2 * 60 + 3)}, 32'hFFFF_FFFF,
           "TIME_NOW after TIME_SET with reserved bits set");
    $display("commands: checked (%0d busy rejections)", n_busy_rejects);

    // ------------------------------------------------------------ SENSE_CAUSE W1C, counters
    clear_irq();
    u_axis.send_retry(3'd0, 16'h0FFF);  // temperature code 4095: RAIL
    u_axis.send_retry(3'd1, 16'hF123);  // oxygen tdata[15:12] != 0: RAIL
    u_axis.send_retry(3'd5, 16'h0123);  // unmapped channel
    wait_ns(300);
    rd(REG_SENSE_CAUSE, d);
    check(d[0] && d[8], $sformatf("SENSE_CAUSE 0x%03h: RAIL not set on both inputs", d));
    check(d[31:12] == 0 && d[7:4] == 0, $sformatf("SENSE_CAUSE reserved bits 0x%08h", d));
    rd(REG_IRQ_STATUS, st);
    check(st[IRQ_T_FAULT] && st[IRQ_O_FAULT], $sformatf("T_FAULT/O_FAULT not set: 0x%02h", st));
    chk_rd(REG_OTHER_CNT, 1, 32'hFFFF_FFFF, "OTHER_CNT after one beat on channel 5");
    // IRQ mask per source: o_irq follows only the enabled bits.
    wr(REG_IRQ_ENABLE, ~((32'h1 << IRQ_T_FAULT) | (32'h1 << IRQ_O_FAULT)) & 32'hFF);
    rd(REG_IRQ_STATUS, st);
    wait_core(6);
    check(irq == |(st[7:0] & ~((8'h1 << IRQ_T_FAULT) | (8'h1 << IRQ_O_FAULT))), $sformatf(
          "o_irq %b with the fault bits masked, IRQ_STATUS 0x%02h", irq, st));
    wr(REG_IRQ_ENABLE, 32'h1 << IRQ_T_FAULT);
    wait_core(6);
    check(irq == 1'b1, "o_irq not set with T_FAULT enabled");
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_T_FAULT);
    wait_core(6);
    check(irq == 1'b0, "o_irq still set after T_FAULT was cleared (O_FAULT masked)");
    chk_rd(REG_IRQ_STATUS, 32'h1 << IRQ_O_FAULT, (32'h1 << IRQ_T_FAULT) | (32'h1 << IRQ_O_FAULT),
           "W1C of T_FAULT keeps O_FAULT");
    wr(REG_IRQ_ENABLE, 32'h1 << IRQ_O_FAULT);
    wait_core(6);
    check(irq == 1'b1, "o_irq not set with O_FAULT enabled");
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_O_FAULT);
    wait_core(6);
    check(irq == 1'b0, "o_irq still set after O_FAULT was cleared");
    wr(REG_IRQ_ENABLE, 0);
    // CNT_CLEAR: writing 0 clears nothing.
    wr(REG_CNT_CLEAR, 0);
    chk_rd(REG_OTHER_CNT, 1, 32'hFFFF_FFFF, "OTHER_CNT kept by CNT_CLEAR = 0");
    wr_strb(REG_SENSE_CAUSE, 32'hFFFF, 4'b0001);
    rd(REG_SENSE_CAUSE, v);
    check(v[3:0] == 0 && v[11:8] == d[11:8], $sformatf(
          "SENSE_CAUSE W1C byte 0: 0x%03h -> 0x%03h", d, v));
    wr_strb(REG_SENSE_CAUSE, 32'hFFFF, 4'b0010);
    chk_rd(REG_SENSE_CAUSE, 0, 32'hFFFF_FFFF, "SENSE_CAUSE W1C byte 1");
    wr(REG_CNT_CLEAR, 1);
    chk_rd(REG_OTHER_CNT, 0, 32'hFFFF_FFFF, "OTHER_CNT after CNT_CLEAR");
    chk_rd(REG_OVERRUN_CNT, 0, 32'hFFFF_FFFF, "OVERRUN_CNT after CNT_CLEAR");
    clear_irq();
    chk_rd(REG_IRQ_STATUS, 0, 32'hFFFF_FFFF, "IRQ_STATUS after clearing all");

    // ------------------------------------------------------------ commit
    rd(REG_INFER_CNT, d);
    // 1: temperature set 1 with a > b in signed order (0x7000 > 0x9000).
    for (int w = 0; w < 30; w++) stage[w] = fz_def[w];
    stage[2] = pk(16'h9000, 16'h7000);
    write_stage(1);
    wr(REG_FZ_COMMIT, 1);
    wait_commit_done();
    rd(REG_IRQ_STATUS, st);
    check(st[IRQ_COMMIT_ERR], "COMMIT_ERR not set for a > b (signed)");
    n_commit_err++;
    check_active(0, "after refused commit a > b");
    clear_irq();
    // 2: oxygen set 3 with c > d.
    for (int w = 0; w < 30; w++) stage[w] = fz_def[w];
    stage[17] = pk(16'd1000, 16'd1700);
    write_stage(1);
    wr(REG_FZ_COMMIT, 1);
    wait_commit_done();
    rd(REG_IRQ_STATUS, st);
    check(st[IRQ_COMMIT_ERR], "COMMIT_ERR not set for c > d");
    n_commit_err++;
    check_active(0, "after refused commit c > d");
    clear_irq();
    // 3: center above 32768.
    for (int w = 0; w < 30; w++) stage[w] = fz_def[w];
    stage[27] = 32769;
    write_stage(1);
    wr(REG_FZ_COMMIT, 1);
    wait_commit_done();
    rd(REG_IRQ_STATUS, st);
    check(st[IRQ_COMMIT_ERR], "COMMIT_ERR not set for center 32769");
    n_commit_err++;
    check_active(0, "after refused commit center");
    clear_irq();
    // 4: enabled rule with consequent 5.
    for (int w = 0; w < 30; w++) stage[w] = fz_def[w];
    stage[22] = 32'h000A_AD98;  // TME, OME -> enable, consequent 5
    write_stage(1);
    wr(REG_FZ_COMMIT, 1);
    wait_commit_done();
    rd(REG_IRQ_STATUS, st);
    check(st[IRQ_COMMIT_ERR], "COMMIT_ERR not set for consequent 5");
    n_commit_err++;
    check_active(0, "after refused commit consequent");
    clear_irq();
    // 5: valid set: moved breakpoints, other centers, a disabled rule with
    // consequent 7 (only enabled rules are checked), a = b = c = d.
    for (int w = 0; w < 30; w++) stage[w] = fz_def[w];
    stage[2]  = pk(16'd6000, 16'd5000);
    stage[3]  = pk(16'd6700, 16'd6100);
    stage[14] = pk(16'd1000, 16'd1000);
    stage[15] = pk(16'd1000, 16'd1000);
    stage[21] = 32'h0009_9978;  // TL, OL: disabled, consequent 7
    stage[24] = 32'h0004_BA98;  // TVH, OVH: disabled, consequent 4
    stage[25] = 0;
    stage[26] = 10000;
    stage[29] = 32768;
    write_stage(1);
    for (int w = 0; w < 30; w++)
    chk_rd(13'(REG_FZ_STAGE + 4 * w), stage[w], 32'hFFFF_FFFF, $sformatf("staging word %0d", w));
    wr(REG_FZ_COMMIT, 1);
    wait_commit_done();
    rd(REG_IRQ_STATUS, st);
    check(!st[IRQ_COMMIT_ERR], "COMMIT_ERR set for a valid set");
    check_active(1, "after a valid commit");
    wait_ns(1500);
    rd(REG_INFER_CNT, v);
    check(v > d, $sformatf("no inference after the commit (INFER_CNT %0d -> %0d)", d, v));
    $display("commit: checked (%0d refused, 1 applied)", n_commit_err);

    $display(
        "top_regs: checks=%0d slverr_cases=%0d busy_rejections=%0d commit_errors=%0d axi_writes=%0d axi_reads=%0d orders aw_first=%0d w_first=%0d together=%0d",
        n_checks, n_slverr_cases, n_busy_rejects, n_commit_err, u_axil.n_writes, u_axil.n_reads,
        u_axil.n_order[0], u_axil.n_order[1], u_axil.n_order[2]);
    $display("cover: c3_busy_rejection=%0d slverr=%0d commit_err=%0d", n_busy_rejects,
             n_slverr_cases, n_commit_err);
    if (n_busy_rejects == 0) fail("cover: no C3 busy rejection");
    if (n_late_fail != 0) fail($sformatf("%0d checks failed (FAIL lines above)", n_late_fail));
    $display("PASS tb_top_regs (seed %0d, %0d checks)", seed, n_checks);
    $finish;
  end
endmodule
