// Top-level test of resets in operation (clocks and errors chapters): core
// reset during AXI4-Lite and stream traffic, sample-domain reset while
// streaming and under backpressure, timebase reset in the middle of an active
// entry, time commands around a timebase reset and against a busy crossing,
// random overlapping resets of two and three domains with full recovery.
`timescale 1ps / 1ps

module tb_top_resets;
  `include "tb_top_common.svh"

  localparam int T_BASE = 12 * 3600;  // 12:00:00
  localparam int DIV_RUN = 150;  // 3 us seconds, above PRESCALE_NO_SKIP
  localparam int STALE_CYC = 2000;  // core cycles (5 us)
  localparam int SAFE_FP = 12345;
  localparam logic [7:0] OUT_SAFE_V = 8'h29;
  localparam logic [31:0] OUT_MODE_V = 32'h0000_9000;  // out6 ON, out7 OFF, 0..5 AUTO
  // Beats that a reset may discard: skid buffer (2), FIFO (FIFO_DEPTH) and
  // the read side's registered beat (1).
  localparam int INFLIGHT_MAX = 2 + FIFO_DEPTH + 1;
  localparam int FZ_ENTRY = 10;

  int tb_period_ps;
  int n_iters;
  bit prog_ok = 0;  // registers and table programmed since the last core reset

  // ---------------------------------------------------------------------------
  // Testbench random numbers (fixed per seed)
  // ---------------------------------------------------------------------------
  int unsigned trng = 32'h7F4A_7C15;
  function automatic int unsigned trnd(input int unsigned range);
    trng = trng ^ (trng << 13);
    trng = trng ^ (trng >> 17);
    trng = trng ^ (trng << 5);
    if (range == 0) return 0;
    return trng % range;
  endfunction

  // ---------------------------------------------------------------------------
  // Cover counters and figures
  // ---------------------------------------------------------------------------
  int cov_core_rst_traffic = 0;  // core reset with the stream running
  int cov_core_rst_axi = 0;  // core reset with an AXI4-Lite transfer in flight
  int cov_core_rst_c3 = 0;  // core reset right after a C3 command was issued
  int cov_smp_rst_traffic = 0;  // sample reset with a beat offered
  int cov_smp_rst_bp = 0;  // sample reset while the stream is backpressured
  int cov_tb_rst_traffic = 0;  // timebase reset with stream or bus traffic
  int cov_tb_mid_entry = 0;  // timebase reset while an AUTO entry drives an output
  int cov_rollover_active = 0;  // 23:59:59 -> 00:00:00 with a fuzzy entry latched
  int cov_busy_reject = 0;  // TIME_SET/PRESCALE refused while C3 busy
  int cov_cmd_after_tb_rst = 0;  // command pending across a timebase reset completed
  int cov_overlap2 = 0;
  int cov_overlap3 = 0;
  int n_exact_stream = 0;  // beat-count checks with an exact expectation
  int n_bounded_stream = 0;  // beat-count checks with an in-flight bound
  int n_value_checks = 0;  // SENSE_VALUE checks against the counting pattern
  int n_sample_checks = 0;  // of which made while streaming
  int n_recoveries = 0;
  longint max_tv_fall_ns = 0;  // timebase reset -> o_time_valid low
  longint max_stale_safe_ns = 0;  // sample reset -> o_safe_active high

  // ---------------------------------------------------------------------------
  // Time-of-day checker: every TIME_NOW read has legal fields and moves
  // forward by the second length of the running divisor (or matches the
  // value of a time set); a violation is a torn read.
  // ---------------------------------------------------------------------------
  longint sec_ps;  // second length of the timebase's divisor
  longint sec_min_ps;  // shortest second length since the reference read
  bit tc_have = 0;  // a reference read exists
  int tc_sod;
  longint tc_ps;
  longint tc_soft_until = 0;  // divisor change / reset in flight: lower bound 0
  bit tc_anchor = 0;  // a time set is expected to appear
  int tc_anchor_sod;
  longint tc_anchor_ps;
  bit tc_need_set = 0;  // timebase reset seen and time invalid: valid forbidden
  bit tc_tb_rst_pend = 0;  // timebase reset seen, invalid not yet read
  int n_time_reads = 0;
  int n_torn = 0;
  int n_chain_checks = 0;
  int n_anchor_hits = 0;

  function automatic bit adv_ok(input int from_sod, input longint from_ps, input int to_sod,
                                input longint to_ps, input bit lenient, input longint sec);
    longint adv, dt, lo, hi;
    adv = longint'((to_sod - from_sod + SECONDS_PER_DAY) % SECONDS_PER_DAY);
    dt  = to_ps - from_ps;
    if (dt < 0) dt = 0;
    // Each read shows a snapshot up to 300 ns old (C2 period and read path).
    hi = (dt + 300_000) / sec + 1 + (lenient ? 1 : 0);
    lo = (lenient || dt < 300_000) ? 0 : (dt - 300_000) / sec;
    return adv >= lo && adv <= hi;
  endfunction

  task automatic tc_note_div(input int div);
    longint s;
    s = longint'(div) * tb_period_ps;
    if (s < sec_min_ps) sec_min_ps = s;
    sec_ps = s;
    tc_soft_until = longint'($time) + 1_000_000;
  endtask

  task automatic tc_tb_reset();
    tc_note_div(PRESCALE_DEFAULT);
    tc_tb_rst_pend = 1;
    tc_soft_until  = longint'($time) + 1_000_000_000;  // cleared by the next set
  endtask

  task automatic tc_set(input int sod);
    tc_anchor = 1;
    tc_anchor_sod = sod;
    tc_anchor_ps = $time;
    tc_need_set = 0;
  endtask

  task automatic tc_check(input logic [31:0] raw, input longint t_ps);
    int sod;
    bit lenient, ok_anchor, ok_chain;
    n_time_reads++;
    sod = tod2sod(raw[16:0]);
    // A reference read taken before a divisor change or reset settled only
    // bounds the advance from above (the prescaler restarted).
    lenient = (tc_ps < tc_soft_until) || (t_ps < tc_soft_until);
    if (raw[29:17] !== 13'd0 || raw[16:12] > 23 || raw[11:6] > 59 || raw[5:0] > 59) begin
      n_torn++;
      $display("torn read (field range or reserved bits): 0x%08h @%0t", raw, t_ps);
      return;
    end
    if (!raw[31]) begin
      if (tc_tb_rst_pend) begin
        tc_tb_rst_pend = 0;
        tc_have = 0;
        tc_need_set = !tc_anchor;
      end
      return;
    end
    check(raw[30] === 1'b1, $sformatf("TIME_NOW valid without TIME_SET: 0x%08h", raw));
    ok_anchor = tc_anchor && adv_ok(tc_anchor_sod, tc_anchor_ps, sod, t_ps, 1'b1, sec_min_ps);
    ok_chain  = tc_have && !tc_need_set && adv_ok(tc_sod, tc_ps, sod, t_ps, lenient, sec_min_ps);
    if (tc_need_set && !tc_anchor)
      fail($sformatf("TIME_NOW valid (0x%08h) after a timebase reset without a time set", raw));
    if (ok_anchor) begin
      tc_anchor = 0;
      n_anchor_hits++;
    end else if (ok_chain) begin
      n_chain_checks++;
    end else if (tc_have || tc_anchor) begin
      n_torn++;
      $display(
          "torn read: %0d (0x%08h) @%0t after %0d @%0t (anchor %0d:%0d, lenient %0d, sec %0d ps)",
          sod, raw, t_ps, tc_sod, tc_ps, tc_anchor, tc_anchor_sod, lenient, sec_min_ps);
    end
    tc_have = 1;
    tc_sod  = sod;
    tc_ps   = t_ps;
    if (!lenient) sec_min_ps = sec_ps;
    tb_tod = 17'(sod);
  endtask

  task automatic rd_time(output logic [31:0] raw);
    rd(REG_TIME_NOW, raw);
    tc_check(raw, longint'(u_axil.last_r_time));
  endtask

  task automatic time_burst(input int n);
    logic [31:0] raw;
    for (int i = 0; i < n; i++) rd_time(raw);
  endtask

  task automatic set_div_chk(input int div);
    wait_cmd_idle();
    wr(REG_PRESCALE, div);
    tc_note_div(div);
    wait_cmd_idle();
  endtask

  task automatic set_time_chk(input int sod);
    wait_cmd_idle();
    tc_set(sod);
    wr(REG_TIME_SET, {15'd0, sod2tod(sod)});
    tc_soft_until = longint'($time) + 1_000_000;
    wait_cmd_idle();
  endtask

  task automatic wait_valid_chk(input string what);
    logic [31:0] raw;
    int n;
    n = 0;
    do begin
      rd_time(raw);
      n++;
      if (n > 400) fail($sformatf("%s: time did not become valid", what));
    end while (!raw[31]);
  endtask

  // ---------------------------------------------------------------------------
  // Stream: one group = temperature (counting code), unmapped channel 5,
  // oxygen (constant clean code), channel 5 again.
  // ---------------------------------------------------------------------------
  bit stream_on = 0;
  bit stream_idle = 1;
  int k0_next = 0;  // index of the next temperature beat
  int k0_cur = 0;  // index of the temperature beat on the bus
  int k5_next = 0;

  function automatic int code0(input int k);
    return 200 + (k % 3800);
  endfunction

  // sensing chapter: sat16(((code * GAIN) >>> 12) + OFFSET), temperature.
  function automatic int scaled0(input int code);
    longint lin;
    lin = ((longint'(code) * 26880) >>> 12) - 11520;
    if (lin > 32767) lin = 32767;
    if (lin < -32768) lin = -32768;
    return int'(lin);
  endfunction

  function automatic int med3(input int a, input int b, input int c);
    if ((a <= b && b <= c) || (c <= b && b <= a)) return b;
    if ((b <= a && a <= c) || (c <= a && a <= b)) return a;
    return c;
  endfunction

  initial begin
    bit acc;
    forever begin
      if (!stream_on) begin
        stream_idle = 1;
        @(posedge smp_clk);
      end else begin
        k0_cur = k0_next;
        u_axis.send(3'd0, 16'(code0(k0_next)), acc);
        k0_next++;
        u_axis.send(3'd5, 16'(k5_next), acc);
        k5_next++;
        u_axis.send(3'd1, 16'd1500, acc);
        u_axis.send(3'd5, 16'(k5_next), acc);
        k5_next++;
      end
    end
  end

  task automatic start_stream();
    stream_idle = 0;
    stream_on   = 1;
  endtask

  task automatic stop_stream();
    int n;
    stream_on = 0;
    n = 0;
    while (!stream_idle) begin
      @(posedge smp_clk);
      n++;
      if (n > 100000) fail("stream did not stop (beat not accepted)");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stream monitor: expected OTHER_CNT range and the temperature beats of the
  // current segment (beats accepted since the stream last resumed).
  // A segment ends when tready is low inside a reset window (a reset was
  // asserted less than 3 us ago). A sample reset may discard up to
  // INFLIGHT_MAX accepted beats; beats accepted after a core reset asserted
  // and before the write side stopped are in flight and always discarded;
  // a core reset also clears OTHER_CNT.
  // ---------------------------------------------------------------------------
  bit core_rst_flag = 0;
  bit smp_rst_flag = 0;
  longint exp_lo = 0;
  longint exp_hi = 0;
  int seg5 = 0;
  bit seg_doomed = 0;
  bit seg_fresh = 1;  // no temperature beat delivered since the last core reset
  bit rwin = 1;
  longint rwin_t = 0;
  int seg0_n = 0;
  int seg0_first = 0;
  int s0_last = -1;
  int s0_last1 = -1;
  int s0_last2 = -1;
  longint n_bp = 0;  // cycles tvalid & !tready, sample domain out of reset
  longint n_seg_closed = 0;

  always @(negedge rst_n) core_rst_flag = 1;
  always @(negedge smp_rst_n) smp_rst_flag = 1;

  always @(posedge smp_clk) begin
    bit acc;
    if (core_rst_flag) begin
      core_rst_flag = 0;
      exp_lo = 0;
      exp_hi = 0;
      seg5 = 0;
      seg_doomed = 1;
      seg_fresh = 1;
      rwin = 1;
      rwin_t = $time;
      seg0_n = 0;
    end
    if (smp_rst_flag) begin
      smp_rst_flag = 0;
      rwin = 1;
      rwin_t = $time;
    end
    if (!rst_n || !smp_rst_n) rwin_t = $time;
    else if (rwin && (longint'($time) - rwin_t) > 3_000_000) rwin = 0;
    acc = (tvalid === 1'b1) && (tready === 1'b1) && (smp_rst_n === 1'b1);
    if (rwin && tready !== 1'b1) begin
      if (seg5 != 0 || seg0_n != 0) n_seg_closed++;
      if (!seg_doomed && seg0_n != 0) seg_fresh = 0;
      if (!seg_doomed) begin
        exp_hi += seg5;
        exp_lo += (seg5 > INFLIGHT_MAX) ? seg5 - INFLIGHT_MAX : 0;
      end
      seg5 = 0;
      seg_doomed = 0;
      seg0_n = 0;
    end
    if (acc && tuser == 3'd5) seg5++;
    if (acc && tuser == 3'd0) begin
      if (seg0_n == 0) seg0_first = k0_cur;
      seg0_n++;
      s0_last2 = s0_last1;
      s0_last1 = s0_last;
      s0_last  = k0_cur;
    end
    if (tvalid === 1'b1 && tready !== 1'b1 && smp_rst_n === 1'b1) n_bp++;
  end

  // Temperature value after beats first..last, the first one the first
  // sample after a core reset (sensing chapter: history filled by it, median
  // of three, scaling, IIR with acc loaded by the first sample).
  function automatic int iir_model(input int first, input int last, input int shift);
    int h0, h1, h2, med;
    longint acc, x;
    h0  = code0(first);
    h1  = h0;
    h2  = h0;
    acc = longint'(scaled0(h0)) <<< 8;
    for (int j = first + 1; j <= last; j++) begin
      h2  = h1;
      h1  = h0;
      h0  = code0(j);
      med = med3(h0, h1, h2);
      x   = longint'(scaled0(med));
      acc = acc + (((x <<< 8) - acc) >>> shift);
    end
    return int'(acc >>> 8);
  endfunction

  // Quiesce the stream and check OTHER_CNT and the temperature value.
  task automatic check_stream(input string what);
    logic [31:0] c, sv;
    longint lo, hi;
    int exp_code;
    stop_stream();
    wait_ns(800);
    lo = exp_lo + (seg_doomed ? 0 : seg5);
    hi = exp_hi + (seg_doomed ? 0 : seg5);
    rd(REG_OTHER_CNT, c);
    check(longint'(c) >= lo && longint'(c) <= hi, $sformatf(
          "%s: OTHER_CNT %0d, expected %0d..%0d (channel-5 beats delivered)", what, c, lo, hi));
    if (lo == hi) n_exact_stream++;
    else n_bounded_stream++;
    // Programmed (IIR_SHIFT = 0): the value is the scaled median of the last
    // three codes. Defaults after a core reset (IIR_SHIFT = 1): the model of
    // the sensing chapter over every beat since the reset.
    if (seg0_n >= 3 && s0_last1 == s0_last - 1 && s0_last2 == s0_last - 2) begin
      rd(REG_SENSE_VALUE, sv);
      if (prog_ok) begin
        exp_code = med3(code0(s0_last2), code0(s0_last1), code0(s0_last));
        check_eq({16'd0, sv[15:0]}, {16'd0, 16'(scaled0(exp_code))}, $sformatf(
                 "%s: SENSE_VALUE[0] after temperature beats %0d..%0d", what, s0_last2, s0_last));
      end else if (seg_fresh && seg0_n == s0_last - seg0_first + 1) begin
        check_eq({16'd0, sv[15:0]}, {16'd0, 16'(iir_model(seg0_first, s0_last, 1))}, $sformatf(
                 "%s: SENSE_VALUE[0] (default IIR) after temperature beats %0d..%0d since the core reset",
                 what,
                 seg0_first,
                 s0_last
                 ));
      end else begin
        fail($sformatf("%s: no SENSE_VALUE expectation (segment not fresh)", what));
      end
      if (seg0_n >= 40)
        check(sv[16] === 1'b1, $sformatf(
              "%s: temperature not healthy after %0d clean samples", what, seg0_n));
      n_value_checks++;
    end else begin
      fail($sformatf(
           "%s: fewer than three temperature beats since the stream resumed (%0d)", what, seg0_n));
    end
    $display("%s: OTHER_CNT %0d in %0d..%0d, temperature segment %0d beats", what, c, lo, hi,
             seg0_n);
  endtask

  // Value read while streaming: the median of three consecutive beats of the
  // current segment, never older than the previous such read.
  int sv_prev_j = -1;
  task automatic sample_sense();
    logic [31:0] sv;
    int first, n_before, v, c, j, last;
    bit found;
    if (rwin || seg0_n < 3 + INFLIGHT_MAX) begin
      rd(REG_STATUS, sv);
      return;
    end
    first = seg0_first;
    rd(REG_SENSE_VALUE, sv);
    if (rwin || seg0_first != first) return;
    last = s0_last;
    v = int'($signed(sv[15:0]));
    // scaled0 is strictly increasing (6.56 LSB per code): invert near the
    // estimate.
    found = 0;
    c = 0;
    for (
        int cc = ((v + 11520) * 4096) / 26880 - 1; cc <= ((v + 11520) * 4096) / 26880 + 2; cc++
    ) begin
      if (!found && cc >= 200 && cc < 4000 && scaled0(cc) == v) begin
        found = 1;
        c = cc;
      end
    end
    check(found, $sformatf("SENSE_VALUE[0] 0x%04h is no code of the counting pattern", sv[15:0]));
    j = last - ((code0(last) - c + 3800) % 3800);
    check(j >= first && j >= sv_prev_j, $sformatf(
          "SENSE_VALUE[0] code %0d (beat %0d) older than the segment start %0d or the last read %0d",
          c,
          j,
          first,
          sv_prev_j
          ));
    sv_prev_j = j;
    n_value_checks++;
    n_sample_checks++;
  endtask

  // ---------------------------------------------------------------------------
  // Schedule entries and the expected outputs (schedule and units chapters)
  // ---------------------------------------------------------------------------
  localparam int N_SLOTS = 5;
  int ent_idx [N_SLOTS];
  int ent_info[N_SLOTS];
  int ent_dev [N_SLOTS];
  int ent_on  [N_SLOTS];
  int ent_off [N_SLOTS];
  bit ent_live[N_SLOTS];
  bit fz_lat  [N_SLOTS];  // expected fuzzy latch
  int fz_eoff [N_SLOTS];  // expected EFF_OFF

  function automatic bit window(input int on, input int off, input int t);
    if (on < off) return (t >= on) && (t < off);
    if (on > off) return (t >= on) || (t < off);
    return 0;
  endfunction

  function automatic logic [7:0] exp_vec(input int t);
    logic [7:0] v;
    v = 0;
    for (int i = 0; i < N_SLOTS; i++) begin
      if (ent_live[i] && ent_info[i] == 1 && window(ent_on[i], ent_off[i], t)) v[ent_dev[i]] = 1;
      if (ent_live[i] && ent_info[i] == 2 && fz_lat[i] && window(ent_on[i], fz_eoff[i], t))
        v[ent_dev[i]] = 1;
    end
    return v;
  endfunction

  // AUTO outputs 0..5 follow the vector when time and vector are valid, else
  // their safe level; output 6 is ON, output 7 OFF.
  function automatic logic [7:0] exp_feed(input logic [7:0] vec, input bit valid);
    logic [7:0] f;
    f = valid ? vec : OUT_SAFE_V;
    f[6] = 1'b1;
    f[7] = 1'b0;
    return f;
  endfunction

  task automatic write_entry(input int slot);
    wr(tbl_addr(ent_idx[slot], 0), entry_word(ent_info[slot], 0, ent_dev[slot], ent_on[slot]));
    wr(tbl_addr(ent_idx[slot], 1), entry_word(ent_info[slot], 1, ent_dev[slot], ent_off[slot]));
    ent_live[slot] = 1;
  endtask

  task automatic clear_entry(input int slot);
    wr(tbl_addr(ent_idx[slot], 0), 0);
    wr(tbl_addr(ent_idx[slot], 1), 0);
    ent_live[slot] = 0;
  endtask

  task automatic init_entries();
    // Timed, device 1, active around T_BASE.
    ent_idx[0]  = 3;
    ent_info[0] = 1;
    ent_dev[0]  = 1;
    ent_on[0]   = T_BASE - 100;
    ent_off[0]  = T_BASE + 3000;
    // Timed, device 4, later window: inactive.
    ent_idx[1]  = 7;
    ent_info[1] = 1;
    ent_dev[1]  = 4;
    ent_on[1]   = T_BASE + 5000;
    ent_off[1]  = T_BASE + 6000;
    // Timed, device 5, window across midnight (on > off): active before off.
    ent_idx[2]  = 200;
    ent_info[2] = 1;
    ent_dev[2]  = 5;
    ent_on[2]   = T_BASE + 4000;
    ent_off[2]  = T_BASE + 3500;
    // Fuzzy, device 3 (programmed in the timebase-reset phase only).
    ent_idx[3]  = FZ_ENTRY;
    ent_info[3] = 2;
    ent_dev[3]  = 3;
    ent_on[3]   = T_BASE - 20;
    ent_off[3]  = T_BASE + 1000;
    // Fuzzy, device 2, window across midnight (timebase-reset phase only).
    ent_idx[4]  = FZ_ENTRY + 1;
    ent_info[4] = 2;
    ent_dev[4]  = 2;
    ent_on[4]   = SECONDS_PER_DAY - 60;
    ent_off[4]  = 600;
    for (int i = 0; i < N_SLOTS; i++) begin
      ent_live[i] = 0;
      fz_lat[i]   = 0;
    end
  endtask

  task automatic program_all();
    wr(REG_IRQ_ENABLE, 32'hFF);
    wr(REG_OUT_SAFE, {24'd0, OUT_SAFE_V});
    wr(REG_OUT_MODE, OUT_MODE_V);
    wr(REG_SAFE_FEED, SAFE_FP);
    // RECOVER 4; IIR_SHIFT 0 on temperature (value = scaled median), 1 on oxygen.
    wr(sense_addr(0, SENSE_FILTER), 32'h0000_0400);
    wr(sense_addr(1, SENSE_FILTER), 32'h0000_0401);
    wr(sense_addr(0, SENSE_STALE), STALE_CYC);
    wr(sense_addr(1, SENSE_STALE), STALE_CYC);
    for (int i = 0; i < 3; i++) write_entry(i);
    wr(REG_CTRL, 1);
    prog_ok = 1;
  endtask

  task automatic core_reset_forget();
    for (int i = 0; i < N_SLOTS; i++) begin
      ent_live[i] = 0;
      fz_lat[i]   = 0;
    end
    prog_ok   = 0;
    sv_prev_j = -1;
  endtask

  // Outputs and OUT_STATE against the model at the current time.
  task automatic check_outputs(input string what);
    logic [31:0] raw, os;
    logic [7:0] vec, fe;
    int t;
    bit valid;
    rd_time(raw);
    valid = raw[31];
    t = tod2sod(raw[16:0]);
    rd(REG_OUT_STATE, os);
    check(time_valid_out === raw[31], $sformatf(
          "%s: o_time_valid %b, TIME_NOW valid %b", what, time_valid_out, raw[31]));
    if (!prog_ok) begin
      check_eq(os & 32'h0000_FFFF, 0, $sformatf("%s: OUT_STATE[15:0] unprogrammed", what));
      check_eq({24'd0, feed_en}, 0, $sformatf("%s: o_feed_en unprogrammed", what));
      return;
    end
    vec = valid ? exp_vec(t) : 8'd0;
    fe  = exp_feed(vec, valid);
    check_eq(os, {15'd0, valid, vec, fe}, $sformatf(
             "%s: OUT_STATE at %0d (valid %0d)", what, t, valid));
    check_eq({24'd0, feed_en}, {24'd0, fe}, $sformatf("%s: o_feed_en at %0d", what, t));
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite traffic that a core reset may cut: the transfer in flight is
  // abandoned and the master's outputs return to idle (the model has no
  // reset handling of its own).
  // ---------------------------------------------------------------------------
  bit axi_busy = 0;
  bit traffic_stop = 0;
  bit traffic_done = 1;

  task automatic axil_abort();
    @(posedge clk);
    u_axil.o_awvalid <= 1'b0;
    u_axil.o_wvalid  <= 1'b0;
    u_axil.o_arvalid <= 1'b0;
    u_axil.o_bready  <= 1'b0;
    u_axil.o_rready  <= 1'b0;
    axi_busy = 0;
    @(posedge clk);
  endtask

  task automatic axi_random_op();
    logic [31:0] d;
    int op;
    op = trnd(8);
    axi_busy = 1;
    case (op)
      0, 1, 2: time_burst(1 + trnd(4));
      3: rd(REG_STATUS, d);
      4: begin
        rd(tbl_addr(ent_idx[0], 0), d);
        if (prog_ok && ent_live[0])
          check_eq(d, entry_word(1, 0, ent_dev[0], ent_on[0]), "table ON word under traffic");
      end
      5: sample_sense();
      6: rd(REG_OTHER_CNT, d);
      default: if (prog_ok) wr(REG_OUT_SAFE, {24'd0, OUT_SAFE_V});
    endcase
    axi_busy = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Status helpers
  // ---------------------------------------------------------------------------
  // A table write is seen at the next scan, which starts at the next second
  // (the prescaler restarts on SET_DIV): one second, the snapshot and one
  // scan after the last write.
  task automatic wait_scan();
    wait_ns(DIV_RUN * 20 + 200 + SCAN_CYCLES_MAX * 25 / 10 + 700);
  endtask

  task automatic wait_healthy(input string what);
    logic [31:0] st;
    int n;
    n = 0;
    do begin
      rd(REG_STATUS, st);
      n++;
      if (n > 600)
        fail($sformatf("%s: inputs not healthy / SAFE_FEED still in use: STATUS 0x%03h", what, st));
    end while (!(st[ST_T_HEALTHY] && st[ST_O_HEALTHY] && !st[ST_SAFE_ACTIVE]));
  endtask

  task automatic wait_time_invalid(input string what, input int max_ns);
    int n;
    n = 0;
    while (time_valid_out !== 1'b0) begin
      @(posedge clk);
      n++;
      if (n > max_ns * 4 / 10)
        fail($sformatf("%s: o_time_valid still 1 after %0d ns", what, max_ns));
    end
  endtask

  task automatic check_table_zero(input string what);
    int e;
    for (int i = 0; i < N_SLOTS; i++)
      for (int w = 0; w < 3; w++)
        chk_rd(tbl_addr(ent_idx[i], w), 0, 32'hFFFF_FFFF, $sformatf(
               "%s: entry %0d word %0d", what, ent_idx[i], w));
    for (int i = 0; i < 4; i++) begin
      e = trnd(256);
      for (int w = 0; w < 3; w++)
      chk_rd(tbl_addr(e, w), 0, 32'hFFFF_FFFF, $sformatf("%s: entry %0d word %0d", what, e, w));
    end
  endtask

  // Register map reset values after a core reset (registers chapter).
  task automatic check_defaults(input string what);
    chk_rd(REG_CTRL, 0, 32'hFFFF_FFFF, {what, ": CTRL"});
    chk_rd(REG_IRQ_ENABLE, 0, 32'hFFFF_FFFF, {what, ": IRQ_ENABLE"});
    // SAFE_FEED may be set by safe_active rising after the reset, OVERRUN by
    // a second that ends during the first scan.
    chk_rd(REG_IRQ_STATUS, 0, ~((32'h1 << IRQ_SAFE_FEED) | (32'h1 << IRQ_OVERRUN)), {
           what, ": IRQ_STATUS"});
    chk_rd(REG_TIME_SET, 0, 32'hFFFF_FFFF, {what, ": TIME_SET"});
    chk_rd(REG_PRESCALE, PRESCALE_DEFAULT, 32'hFFFF_FFFF, {what, ": PRESCALE"});
    chk_rd(REG_OUT_MODE, 0, 32'hFFFF_FFFF, {what, ": OUT_MODE"});
    chk_rd(REG_OUT_SAFE, 0, 32'hFFFF_FFFF, {what, ": OUT_SAFE"});
    chk_rd(REG_SAFE_FEED, 18204, 32'hFFFF_FFFF, {what, ": SAFE_FEED"});
    chk_rd(sense_addr(0, SENSE_FILTER), 32'h0000_1001, 32'hFFFF_FFFF, {what, ": SENSE[0].FILTER"});
    chk_rd(sense_addr(1, SENSE_FILTER), 32'h0000_1001, 32'hFFFF_FFFF, {what, ": SENSE[1].FILTER"});
    chk_rd(sense_addr(0, SENSE_STALE), 4_000_000, 32'hFFFF_FFFF, {what, ": SENSE[0].STALE"});
    chk_rd(sense_addr(1, SENSE_STALE), 4_000_000, 32'hFFFF_FFFF, {what, ": SENSE[1].STALE"});
    chk_rd(REG_SENSE_CAUSE, 0, 32'hFFFF_FFFF, {what, ": SENSE_CAUSE"});
    for (int i = 0; i < 7; i++)
      chk_rd(13'(REG_SKIP_CNT0 + 4 * i), 0, 32'hFFFF_FFFF, $sformatf("%s: SKIP_CNT[%0d]", what, i));
    chk_rd(REG_OVERRUN_CNT, 0, 32'hFFFF_FFFF, {what, ": OVERRUN_CNT"});
    chk_rd(REG_FZ_STAGE, 32'h8000_8000, 32'hFFFF_FFFF, {what, ": FZ_STAGE word 0"});
    chk_rd(13'(REG_FZ_ACTIVE + 4 * 25), 18204, 32'hFFFF_FFFF, {what, ": FZ_ACTIVE word 25"});
    chk_rd(REG_STATUS, 32'h0000_0003, 32'h0000_0107, {what, ": STATUS time valid, set, idle"});
  endtask

  // ---------------------------------------------------------------------------
  // (a) Core reset during AXI4-Lite and stream traffic
  // ---------------------------------------------------------------------------
  task automatic phase_core_reset(input string what);
    logic [31:0] raw;
    int sod_before, sod_after, dly, n;
    longint t_before, t_after, adv_max;
    check_outputs({what, ": before"});
    time_burst(4);
    sod_before = tc_sod;
    t_before   = tc_ps;
    // A divisor command (same value) in flight at the reset: the timebase
    // either applies it or not; the time keeps running either way.
    wait_cmd_idle();
    wr(REG_PRESCALE, DIV_RUN);
    tc_note_div(DIV_RUN);
    cov_core_rst_c3++;
    dly = 5 + trnd(120);
    fork
      begin : a_traffic
        forever axi_random_op();
      end
    join_none
    wait_ns(dly);
    n = 0;
    while (!axi_busy) begin
      @(posedge clk);
      n++;
      if (n > 1000) fail({what, ": bus traffic did not start"});
    end
    #(1000 + trnd(9000));
    rst_n = 1'b0;
    disable a_traffic;
    if (stream_on) cov_core_rst_traffic++;
    if (axi_busy) cov_core_rst_axi++;
    core_reset_forget();
    axil_abort();
    wait_core(2);
    check(feed_en === 8'd0 && irq === 1'b0 && time_valid_out === 1'b0, $sformatf(
          "%s: outputs in core reset feed_en %b irq %b time_valid %b",
          what,
          feed_en,
          irq,
          time_valid_out
          ));
    #(trnd(300_000));
    rst_n = 1'b1;
    wait_scrub_done();
    // Time valid again within one snapshot, and it continues the earlier time.
    rd_time(raw);
    check(raw[31] === 1'b1 && raw[30] === 1'b1, $sformatf(
          "%s: TIME_NOW 0x%08h after the scrub (time not valid again)", what, raw));
    sod_after = tod2sod(raw[16:0]);
    t_after   = u_axil.last_r_time;
    adv_max   = (t_after - t_before + 300_000) / sec_min_ps + 2;
    check(((sod_after - sod_before + SECONDS_PER_DAY) % SECONDS_PER_DAY) <= adv_max, $sformatf(
          "%s: time %0d after core reset does not continue %0d (at most %0d s later)",
          what,
          sod_after,
          sod_before,
          adv_max
          ));
    check_defaults(what);
    check_table_zero(what);
    check_outputs({what, ": after reset"});
    check(feed_en === 8'd0, $sformatf("%s: o_feed_en %b after core reset", what, feed_en));
    check_stream({what, ": stream after core reset"});
    start_stream();
    // Recovery: program; the divisor is written again so that PRESCALE and
    // the timebase agree.
    program_all();
    set_div_chk(DIV_RUN);
    chk_rd(REG_PRESCALE, DIV_RUN, 32'hFFFF_FFFF, {what, ": PRESCALE rewritten"});
    wait_scan();
    check_outputs({what, ": recovered"});
    wait_healthy({what, ": recovered"});
    n_recoveries++;
  endtask

  // ---------------------------------------------------------------------------
  // (b) Sample-domain reset during streaming: stale inputs, SAFE_FEED
  // ---------------------------------------------------------------------------
  task automatic phase_smp_reset();
    logic [31:0] st, irqs, cause, fp, x1, x2;
    longint t_rst, lo, hi;
    wait_healthy("sample reset: before");
    wr(REG_IRQ_STATUS, 32'hFF);
    wr(REG_SENSE_CAUSE, 32'h0000_0F0F);
    time_burst(3);
    wait_ns(trnd(300));
    #(trnd(9973));
    t_rst = $time;
    smp_rst_n = 1'b0;
    if (tvalid === 1'b1) cov_smp_rst_traffic++;
    wait_ns(1000);
    // No beat arrives while the sample domain is in reset.
    rd(REG_OTHER_CNT, x1);
    time_burst(4);
    lo = exp_lo;
    hi = exp_hi;
    check(longint'(x1) >= lo && longint'(x1) <= hi, $sformatf(
          "sample reset: OTHER_CNT %0d in reset, expected %0d..%0d", x1, lo, hi));
    if (lo == hi) n_exact_stream++;
    else n_bounded_stream++;
    wait_ns(STALE_CYC * 25 / 10 + 800);
    rd(REG_OTHER_CNT, x2);
    check_eq(x2, x1, "sample reset: OTHER_CNT moved while the sample domain was in reset");
    // Both inputs stale: faulted, SAFE_FEED in use, IRQ.
    rd(REG_SENSE_CAUSE, cause);
    check_eq(cause & 32'h0000_0F0F, (32'h1 << CAUSE_STALE) | (32'h1 << (8 + CAUSE_STALE)),
             "sample reset: SENSE_CAUSE (STALE on both inputs)");
    rd(REG_IRQ_STATUS, irqs);
    check_eq(irqs & 32'h0E,
             (32'h1 << IRQ_T_FAULT) | (32'h1 << IRQ_O_FAULT) | (32'h1 << IRQ_SAFE_FEED),
             "sample reset: IRQ_STATUS T/O_FAULT, SAFE_FEED");
    rd(REG_STATUS, st);
    check(st[ST_SAFE_ACTIVE] && !st[ST_T_HEALTHY] && !st[ST_O_HEALTHY], $sformatf(
          "sample reset: STATUS 0x%03h (expected SAFE_ACTIVE, inputs not healthy)", st));
    rd(REG_FP_IN_USE, fp);
    check_eq(fp, {15'd0, 1'b1, 16'(SAFE_FP)}, "sample reset: FP_IN_USE = {1, SAFE_FEED}");
    check(safe_active_out === 1'b1 && irq === 1'b1, $sformatf(
          "sample reset: o_safe_active %b o_irq %b", safe_active_out, irq));
    if (longint'(u_mon.last_safe_rise_time) > t_rst) begin
      longint d;
      d = (longint'(u_mon.last_safe_rise_time) - t_rst) / 1000;
      if (d > max_stale_safe_ns) max_stale_safe_ns = d;
      check(d <= STALE_CYC * 25 / 10 + 500, $sformatf(
            "sample reset: SAFE_FEED %0d ns after the last sample (STALE_LIMIT %0d cycles)",
            d,
            STALE_CYC
            ));
    end else begin
      fail("sample reset: o_safe_active did not rise");
    end
    check_outputs("sample reset: outputs unaffected");
    smp_rst_n = 1'b1;
    wait_ns(500);
    wait_healthy("sample reset: after");
    time_burst(3);
    check_stream("sample reset: stream after resume");
    start_stream();
  endtask

  // Sample reset while the stream is backpressured (core reset holding C1).
  task automatic phase_smp_reset_bp();
    longint s0;
    int n;
    bit core_first;
    wait_healthy("backpressure: before");
    s0 = u_axis.n_stall;
    rst_n = 1'b0;
    cov_core_rst_traffic++;
    core_reset_forget();
    n = 0;
    while (u_axis.n_stall < s0 + 20) begin
      @(posedge smp_clk);
      n++;
      if (n > 1000) fail("backpressure: tready did not fall with the core in reset");
    end
    #(trnd(7919));
    if (tvalid === 1'b1 && tready === 1'b0) cov_smp_rst_bp++;
    smp_rst_n  = 1'b0;
    core_first = trnd(2);
    wait_ns(50 + trnd(400));
    if (core_first) rst_n = 1'b1;
    else smp_rst_n = 1'b1;
    wait_ns(trnd(600));
    #(trnd(997));
    rst_n = 1'b1;
    smp_rst_n = 1'b1;
    wait_scrub_done();
    check_outputs("backpressure: after reset");
    program_all();
    set_div_chk(DIV_RUN);
    wait_ns(2000);
    check_stream("backpressure: stream after both sides resumed");
    start_stream();
    wait_healthy("backpressure: recovered");
    wait_scan();
    check_outputs("backpressure: recovered");
    n_recoveries++;
  endtask

  // ---------------------------------------------------------------------------
  // (c) Timebase reset in the middle of an active entry: fuzzy entry in
  // slot, latched at set_sod, timebase reset, recovery at rec_sod.
  // ---------------------------------------------------------------------------
  task automatic tb_reset_mid_entry(input int slot, input int set_sod, input int rec_sod,
                                    input string what);
    logic [31:0] fp, irqs;
    int eff, dur, hold_ps, dev;
    longint t_rst, lat_ns, bound_ns;
    dev = ent_dev[slot];
    // Stopped stream: the inputs are stale, so FP in use is SAFE_FEED and
    // the fuzzy latch is predictable.
    rd(REG_FP_IN_USE, fp);
    check_eq(fp, {15'd0, 1'b1, 16'(SAFE_FP)}, {what, ": FP_IN_USE with stale inputs"});
    set_time_chk(set_sod);
    wait_valid_chk(what);
    write_entry(slot);
    // eff = (dur * FP + 16384) >> 15, eff_off = (on + eff) mod 86400.
    dur = (ent_off[slot] - ent_on[slot] + SECONDS_PER_DAY) % SECONDS_PER_DAY;
    eff = int'((longint'(dur) * SAFE_FP + 16384) >>> 15);
    fz_eoff[slot] = sod_add(ent_on[slot], eff);
    fz_lat[slot] = 1;
    wait_scan();
    chk_rd(tbl_addr(ent_idx[slot], 2), {1'b1, 14'd0, 17'(fz_eoff[slot])}, 32'hFFFF_FFFF, {
           what, ": fuzzy latch {LATCHED, EFF_OFF}"});
    check_outputs({what, ": before timebase reset"});
    check(feed_en[dev] === 1'b1, $sformatf(
          "%s: fuzzy entry not active before the reset (feed_en %b)", what, feed_en));
    if (!window(ent_on[slot], ent_off[slot], 0)) begin
      wr(REG_IRQ_STATUS, 32'hFF);
    end else begin
      // Window across midnight: let the time roll over with the entry active.
      logic [31:0] raw;
      int n;
      n = 0;
      do begin
        rd_time(raw);
        n++;
        if (n > 800) fail({what, ": time did not roll over to 00:00:xx"});
      end while (!(raw[31] && tod2sod(
          raw[16:0]
      ) < 600));
      cov_rollover_active++;
      wr(REG_IRQ_STATUS, 32'hFF);
      check_outputs({what, ": after midnight"});
      check(feed_en[dev] === 1'b1, {what, ": fuzzy entry not active after midnight"});
    end
    time_burst(3);
    wait_ns(trnd(1000));
    #(trnd(19991));
    hold_ps = 21_000 + trnd(780_000);
    if (feed_en[dev] && (feed_en & 8'h3F & ~(8'h1 << dev)) != 0) cov_tb_mid_entry++;
    t_rst = $time;
    tb_rst_n = 1'b0;
    tc_tb_reset();
    fork
      begin
        #(hold_ps);
        tb_rst_n = 1'b1;
      end
      time_burst(6);
    join
    // Invalid within one round trip after the reset ends (reset stretch,
    // source guard, transfer, registers), or by the snapshot timeout.
    bound_ns = (hold_ps / 1000) + 200 + 60 + 200 + 40;
    if (bound_ns > SNAP_TIMEOUT * 25 / 10 + 250) bound_ns = SNAP_TIMEOUT * 25 / 10 + 250;
    wait_time_invalid(what, 4000);
    wait_core(3);
    check(longint'(u_mon.last_tv_fall_time) > t_rst, {what, ": no o_time_valid fall recorded"});
    lat_ns = (longint'(u_mon.last_tv_fall_time) - t_rst) / 1000;
    if (lat_ns > max_tv_fall_ns) max_tv_fall_ns = lat_ns;
    check(lat_ns <= bound_ns, $sformatf(
          "%s: time invalid %0d ns after the timebase reset (bound %0d, hold %0d ns)",
          what,
          lat_ns,
          bound_ns,
          hold_ps / 1000
          ));
    wait_ns(2500);
    time_burst(4);
    chk_rd(REG_TIME_NOW, 0, 32'hFFFF_FFFF, {what, ": TIME_NOW 00:00:00, not set, not valid"});
    chk_rd(REG_STATUS, 0, 32'h3, {what, ": STATUS TIME_VALID, TIME_SET"});
    rd(REG_IRQ_STATUS, irqs);
    check(irqs[IRQ_TIME_LOST] === 1'b1 && irq === 1'b1, $sformatf(
          "%s: TIME_LOST %b o_irq %b", what, irqs[IRQ_TIME_LOST], irq));
    check(time_valid_out === 1'b0, {what, ": o_time_valid after timebase reset"});
    fz_lat[slot] = 0;
    check_outputs({what, ": AUTO outputs at safe levels"});
    // 00:00:00 lies inside the midnight window: the latch clears because
    // the time is invalid, not because the window closed.
    chk_rd(tbl_addr(ent_idx[slot], 2), 0, 32'hFFFF_FFFF, {what, ": fuzzy latch cleared"});
    chk_rd(tbl_addr(ent_idx[slot], 0), entry_word(2, 0, dev, ent_on[slot]), 32'hFFFF_FFFF, {
           what, ": fuzzy ON word kept"});
    chk_rd(REG_PRESCALE, DIV_RUN, 32'hFFFF_FFFF, {what, ": PRESCALE keeps the value written"});
    wait_ns(1000);
    chk_rd(REG_TIME_NOW, 0, 32'hFFFF_FFFF, {what, ": time stays 00:00:00 (default divisor)"});
    rd(REG_IRQ_STATUS, irqs);
    check(irqs[IRQ_TIME_LOST] === 1'b1, {what, ": TIME_LOST not sticky"});
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_TIME_LOST);
    rd(REG_IRQ_STATUS, irqs);
    // OVERRUN may be set: the time jumped while a scan ran.
    check((irqs & ~(32'h1 << IRQ_OVERRUN)) == 0, $sformatf(
          "%s: IRQ_STATUS 0x%02h after W1C of TIME_LOST", what, irqs));
    wr(REG_IRQ_STATUS, 32'hFF);
    wait_core(4);
    check(irq === 1'b0, {what, ": o_irq after W1C"});
    // Recovery: the latch forms again at the next valid scan in the window.
    set_div_chk(DIV_RUN);
    set_time_chk(rec_sod);
    wait_valid_chk({what, ": recovery"});
    fz_lat[slot] = window(ent_on[slot], ent_off[slot], rec_sod);
    wait_scan();
    chk_rd(tbl_addr(ent_idx[slot], 2), fz_lat[slot] ? {1'b1, 14'd0, 17'(fz_eoff[slot])} : 32'd0,
           32'hFFFF_FFFF, {what, ": latch after recovery"});
    check_outputs({what, ": recovered"});
    clear_entry(slot);
    fz_lat[slot] = 0;
    n_recoveries++;
  endtask

  task automatic phase_tb_reset_mid_entry();
    stop_stream();
    wait_ns(STALE_CYC * 25 / 10 + 800);
    tb_reset_mid_entry(3, T_BASE + 100, T_BASE + 200, "mid-entry");
    // Across midnight: latched at 23:59:56, the time rolls over to 00:00:xx
    // with the entry active, then the timebase resets to 00:00:00.
    tb_reset_mid_entry(4, SECONDS_PER_DAY - 4, SECONDS_PER_DAY - 20, "mid-entry across midnight");
    set_time_chk(T_BASE + 250);
    wait_valid_chk("mid-entry: back to noon");
    start_stream();
    wait_healthy("mid-entry: stream back");
  endtask

  // ---------------------------------------------------------------------------
  // (d) Time set just before and while the timebase is in reset; (e) busy
  // ---------------------------------------------------------------------------
  task automatic phase_cmd_tb_reset();
    logic [31:0] st, irqs, raw;
    logic [1:0] resp;
    int a_sod, a2_sod, x_sod;
    // While in reset: accepted, pending, completes after the reset.
    wait_cmd_idle();
    wr(REG_IRQ_STATUS, 32'hFF);
    tb_rst_n = 1'b0;
    if (stream_on) cov_tb_rst_traffic++;
    tc_tb_reset();
    wait_ns(100 + trnd(200));
    a_sod = T_BASE + 500;
    tc_set(a_sod);
    wr_expect(REG_TIME_SET, {15'd0, sod2tod(a_sod)}, 4'hF, RESP_OKAY,
              "TIME_SET while the timebase is in reset");
    wait_ns(100);
    rd(REG_STATUS, st);
    check(st[ST_CMD_BUSY] === 1'b1, $sformatf(
          "command pending in timebase reset: STATUS 0x%03h without CMD_BUSY", st));
    // (e) A second command while the first is pending.
    wr_expect(REG_TIME_SET, {15'd0, sod2tod(T_BASE + 900)}, 4'hF, RESP_SLVERR,
              "second TIME_SET while C3 busy");
    cov_busy_reject++;
    rd(REG_IRQ_STATUS, irqs);
    check(irqs[IRQ_CMD_ERR] === 1'b1, "CMD_ERR not set by the refused TIME_SET");
    wr_expect(REG_PRESCALE, 77, 4'hF, RESP_SLVERR, "PRESCALE while C3 busy");
    cov_busy_reject++;
    chk_rd(REG_TIME_SET, {15'd0, sod2tod(a_sod)}, 32'hFFFF_FFFF,
           "TIME_SET keeps the accepted value");
    chk_rd(REG_PRESCALE, DIV_RUN, 32'hFFFF_FFFF, "PRESCALE unchanged by the refused write");
    wait_ns(600);
    tb_rst_n = 1'b1;
    tc_anchor_ps = $time;
    wait_cmd_idle();
    wait_ns(500);
    chk_rd(REG_TIME_NOW, {2'b11, 13'd0, sod2tod(a_sod)}, 32'hFFFF_FFFF,
           "TIME_SET issued in timebase reset completed after it");
    cov_cmd_after_tb_rst++;
    time_burst(3);
    chk_rd(REG_TIME_NOW, {2'b11, 13'd0, sod2tod(a_sod)}, 32'hFFFF_FFFF,
           "time held at the set value (default divisor after timebase reset)");
    // Just before: the timebase resets right after the write's response,
    // before it can have captured the command.
    u_axil.max_valid_dly = 0;
    u_axil.max_ready_dly = 0;
    wait_cmd_idle();
    a2_sod = T_BASE + 700;
    tc_set(a2_sod);
    wr(REG_TIME_SET, {15'd0, sod2tod(a2_sod)});
    tb_rst_n = 1'b0;
    tc_tb_reset();
    wait_ns(60 + trnd(300));
    tb_rst_n = 1'b1;
    tc_anchor_ps = $time;
    u_axil.max_valid_dly = 2;
    u_axil.max_ready_dly = 2;
    wait_cmd_idle();
    wait_ns(500);
    chk_rd(REG_TIME_NOW, {2'b11, 13'd0, sod2tod(a2_sod)}, 32'hFFFF_FFFF,
           "TIME_SET issued just before a timebase reset completed after it");
    cov_cmd_after_tb_rst++;
    time_burst(3);
    // (e) back to back without a reset: the second command is refused.
    set_div_chk(DIV_RUN);
    wr(REG_IRQ_STATUS, 32'hFF);
    u_axil.max_valid_dly = 0;
    u_axil.max_ready_dly = 0;
    x_sod = T_BASE + 800;
    tc_set(x_sod);
    wr(REG_TIME_SET, {15'd0, sod2tod(x_sod)});
    wr_resp(REG_TIME_SET, {15'd0, sod2tod(T_BASE + 30)}, 4'hF, resp);
    u_axil.max_valid_dly = 2;
    u_axil.max_ready_dly = 2;
    check(resp === RESP_SLVERR, $sformatf(
          "back-to-back TIME_SET answered %b (expected SLVERR)", resp));
    cov_busy_reject++;
    rd(REG_IRQ_STATUS, irqs);
    check(irqs[IRQ_CMD_ERR] === 1'b1, "CMD_ERR not set by the back-to-back TIME_SET");
    chk_rd(REG_TIME_SET, {15'd0, sod2tod(x_sod)}, 32'hFFFF_FFFF,
           "TIME_SET keeps the first back-to-back value");
    wait_cmd_idle();
    wait_ns(400);
    rd_time(raw);
    check(raw[31] && ((tod2sod(raw[16:0]) - x_sod + SECONDS_PER_DAY) % SECONDS_PER_DAY) <= 1,
          $sformatf("time 0x%08h after the refused command (expected %0d)", raw, x_sod));
    wr(REG_IRQ_STATUS, 32'hFF);
    wait_scan();
    check_outputs("commands: outputs");
  endtask

  // ---------------------------------------------------------------------------
  // (f) Overlapping resets of two or three domains at random times
  // ---------------------------------------------------------------------------
  task automatic overlap_iter(input int it, input logic [2:0] mask);
    longint off_ps [3];
    longint hold_ps[3];
    longint min_ps [3];
    logic [31:0] raw, irqs;
    int n, new_sod;
    bit tv_before;
    string what;
    what = $sformatf("overlap %0d mask %b", it, mask);
    min_ps[0] = 3000;
    min_ps[1] = 11000;
    min_ps[2] = 21000;
    for (int d = 0; d < 3; d++) begin
      off_ps[d]  = longint'(trnd(400_000)) + 1 + trnd(997);
      hold_ps[d] = min_ps[d] + ((trnd(4) == 0) ? trnd(5000) : trnd(900_000));
    end
    wr(REG_IRQ_STATUS, 32'hFF);
    tv_before = time_valid_out;
    if (mask == 3'b111) cov_overlap3++;
    else cov_overlap2++;
    traffic_stop = 0;
    traffic_done = 0;
    fork
      begin : f_traffic
        while (!traffic_stop) axi_random_op();
        traffic_done = 1;
      end
    join_none
    fork
      begin
        if (mask[0]) begin
          #(off_ps[0]);
          rst_n = 1'b0;
          disable f_traffic;
          if (stream_on) cov_core_rst_traffic++;
          if (axi_busy) cov_core_rst_axi++;
          core_reset_forget();
          axil_abort();
          traffic_done = 1;
          #(hold_ps[0]);
          rst_n = 1'b1;
        end
      end
      begin
        if (mask[1]) begin
          #(off_ps[1]);
          if (tvalid === 1'b1) cov_smp_rst_traffic++;
          if (tvalid === 1'b1 && tready !== 1'b1) cov_smp_rst_bp++;
          smp_rst_n = 1'b0;
          #(hold_ps[1]);
          smp_rst_n = 1'b1;
        end
      end
      begin
        if (mask[2]) begin
          #(off_ps[2]);
          if (stream_on || axi_busy) cov_tb_rst_traffic++;
          if (feed_en[1] && prog_ok) cov_tb_mid_entry++;
          tb_rst_n = 1'b0;
          tc_tb_reset();
          #(hold_ps[2]);
          tb_rst_n = 1'b1;
        end
      end
    join
    traffic_stop = 1;
    n = 0;
    while (!traffic_done) begin
      @(posedge clk);
      n++;
      if (n > 20000) fail({what, ": bus traffic did not stop"});
    end
    // Recovery.
    if (mask[0]) begin
      wait_scrub_done();
      chk_rd(REG_CTRL, 0, 32'hFFFF_FFFF, {what, ": CTRL after core reset"});
      chk_rd(REG_OUT_MODE, 0, 32'hFFFF_FFFF, {what, ": OUT_MODE after core reset"});
      chk_rd(tbl_addr(ent_idx[0], 0), 0, 32'hFFFF_FFFF, {what, ": table after core reset"});
      check(feed_en === 8'd0, $sformatf("%s: o_feed_en %b after core reset", what, feed_en));
    end
    if (mask[2]) begin
      // 00:00:00, not set: invalid within the snapshot timeout at most.
      wait_time_invalid(what, 4000);
      wait_ns(300);
      time_burst(2);
      chk_rd(REG_TIME_NOW, 0, 32'hFFFF_FFFF, {what, ": TIME_NOW after timebase reset"});
      if (!mask[0] && tv_before) begin
        rd(REG_IRQ_STATUS, irqs);
        check(irqs[IRQ_TIME_LOST] === 1'b1, {what, ": TIME_LOST after timebase reset"});
      end
      if (prog_ok) begin
        wait_ns(2000);
        check_outputs({what, ": AUTO outputs at safe levels"});
      end
    end
    program_all();
    if (mask[0] || mask[2]) set_div_chk(DIV_RUN);
    if (mask[2]) begin
      new_sod = T_BASE + 300 + 37 * it;
      set_time_chk(new_sod);
    end
    wait_valid_chk(what);
    wait_scan();
    check_outputs({what, ": recovered"});
    time_burst(30);
    check_stream({what, ": stream"});
    start_stream();
    wait_healthy({what, ": recovered"});
    wr(REG_IRQ_STATUS, 32'hFF);
    n_recoveries++;
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [2:0] mask;
    if (!$value$plusargs("iters=%d", n_iters)) n_iters = 12;
    u_clk.watchdog_limit = 200_000 + 40_000 * n_iters;
    trng = trng ^ (seed * 32'h2545_F491);
    if (trng == 0) trng = 1;
    void'(trnd(2));
    init_entries();
    power_on_reset();
    tb_period_ps = u_clk.tb_half_a + u_clk.tb_half_b;
    sec_ps = longint'(PRESCALE_DEFAULT) * tb_period_ps;
    sec_min_ps = sec_ps;
    u_axil.max_valid_dly = 2;
    u_axil.max_ready_dly = 2;
    u_axis.max_gap = 2;
    program_all();
    set_div_chk(DIV_RUN);
    set_time_chk(T_BASE);
    wait_valid_chk("start");
    start_stream();
    wait_scan();
    wait_healthy("start");
    check_outputs("start");
    time_burst(150);
    $display("phase: core reset during traffic");
    phase_core_reset("core reset");
    $display("phase: sample reset during streaming");
    phase_smp_reset();
    $display("phase: sample reset under backpressure");
    phase_smp_reset_bp();
    $display("phase: timebase reset in the middle of an active entry");
    phase_tb_reset_mid_entry();
    $display("phase: commands around a timebase reset, busy crossing");
    phase_cmd_tb_reset();
    $display("phase: overlapping resets (%0d iterations)", n_iters);
    for (int it = 0; it < n_iters; it++) begin
      case (it % 4)
        0: mask = 3'b111;
        1: mask = 3'b011;
        2: mask = 3'b101;
        default: mask = 3'b110;
      endcase
      overlap_iter(it, mask);
    end
    phase_core_reset("final core reset");
    time_burst(150);
    // Summary.
    $display(
        "top_resets: checks=%0d time_reads=%0d chain_checks=%0d set_anchors=%0d torn_reads=%0d recoveries=%0d",
        n_checks, n_time_reads, n_chain_checks, n_anchor_hits, n_torn, n_recoveries);
    $display(
        "top_resets: stream beats sent=%0d dropped_by_reset=%0d stall_cycles=%0d tb_bp_cycles=%0d segments=%0d exact_count_checks=%0d bounded_count_checks=%0d value_checks=%0d (%0d while streaming)",
        u_axis.n_sent, u_axis.n_dropped, u_axis.n_stall, n_bp, n_seg_closed, n_exact_stream,
        n_bounded_stream, n_value_checks, n_sample_checks);
    $display("top_resets: max timebase-reset-to-invalid %0d ns, max stale-to-SAFE_FEED %0d ns",
             max_tv_fall_ns, max_stale_safe_ns);
    $display("cover: stream_backpressure=%0d", u_axis.n_stall);
    $display("cover: timebase_reset_mid_entry=%0d rollover_with_active_entry=%0d",
             cov_tb_mid_entry, cov_rollover_active);
    $display(
        "cover: reset_during_traffic core=%0d core_axi_in_flight=%0d core_c3_in_flight=%0d sample=%0d sample_backpressured=%0d timebase=%0d",
        cov_core_rst_traffic, cov_core_rst_axi, cov_core_rst_c3, cov_smp_rst_traffic,
        cov_smp_rst_bp, cov_tb_rst_traffic);
    $display("cover: c3_busy_rejection=%0d cmd_completed_after_timebase_reset=%0d",
             cov_busy_reject, cov_cmd_after_tb_rst);
    $display("cover: overlap_two=%0d overlap_three=%0d", cov_overlap2, cov_overlap3);
    $display("torn_reads=%0d", n_torn);
    if (n_torn > 0) fail($sformatf("%0d torn TIME_NOW reads", n_torn));
    if (u_axis.n_stall == 0 || n_bp == 0) fail("cover: no stream backpressure observed");
    if (cov_tb_mid_entry == 0) fail("cover: no timebase reset in the middle of an active entry");
    if (cov_rollover_active == 0) fail("cover: no midnight rollover with an active entry");
    if (cov_core_rst_traffic == 0 || cov_core_rst_axi == 0)
      fail("cover: no core reset during stream and bus traffic");
    if (cov_smp_rst_traffic == 0 || cov_smp_rst_bp == 0)
      fail("cover: no sample reset during streaming / under backpressure");
    if (cov_tb_rst_traffic == 0) fail("cover: no timebase reset during traffic");
    if (cov_busy_reject == 0) fail("cover: no C3 busy rejection");
    if (cov_cmd_after_tb_rst == 0) fail("cover: no command completed after a timebase reset");
    if (cov_overlap2 == 0 || cov_overlap3 == 0) fail("cover: overlapping resets not exercised");
    if (n_exact_stream == 0 || n_value_checks == 0) fail("cover: no exact stream check");
    $display("PASS top_resets (seed %0d, %0d checks)", seed, n_checks);
    $finish;
  end
endmodule
