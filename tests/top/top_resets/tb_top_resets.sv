// Top-level test of resets in operation (clocks and errors chapters): core
// reset during bus and stream traffic and with a C3 command in flight, sample
// reset while streaming and under backpressure, timebase reset mid-entry,
// timebase clock stop, time commands around a timebase reset, overlapping
// resets; AUTO outputs checked against time valid every cycle.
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
  int cov_overlap2 = 0;  // two reset windows overlapped in time
  int cov_overlap3 = 0;  // three reset windows overlapped in time
  int cov_tb_clk_stop = 0;  // timebase clock stopped with entries active, seen invalid
  int n_exact_stream = 0;  // beat-count checks with an exact expectation
  int n_bounded_stream = 0;  // beat-count checks with an in-flight bound
  int n_value_checks = 0;  // SENSE_VALUE checks against the counting pattern
  int n_sample_checks = 0;  // of which made while streaming
  int n_recoveries = 0;
  longint max_tv_fall_ns = 0;  // timebase reset -> o_time_valid low
  longint max_stale_safe_ns = 0;  // sample reset -> o_safe_active high
  int clk_stop_fall_cyc = -1;  // last timebase edge -> o_time_valid low, core cycles
  int clk_stop_rise_ns = -1;  // timebase clock restart -> o_time_valid high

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
    longint sec_len;
    sec_len = longint'(div) * tb_period_ps;
    if (sec_len < sec_min_ps) sec_min_ps = sec_len;
    sec_ps = sec_len;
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

  task automatic time_burst(input int n_reads);
    logic [31:0] raw;
    for (int i = 0; i < n_reads; i++) rd_time(raw);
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
    // Applied once CMD_BUSY clears; a snapshot loaded after it reaches the
    // core within two C2 round trips, so the next read shows the set time.
    wait_ns(400);
  endtask

  task automatic wait_valid_chk(input string what);
    logic [31:0] raw;
    int n_reads;
    n_reads = 0;
    do begin
      rd_time(raw);
      n_reads++;
      if (n_reads > 400) fail($sformatf("%s: time did not become valid", what));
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

  function automatic int code0(input int beat);
    return 200 + (beat % 3800);
  endfunction

  // sensing chapter: sat16(((code * GAIN) >>> 12) + OFFSET), temperature.
  function automatic int scaled0(input int code);
    longint lin;
    lin = ((longint'(code) * 26880) >>> 12) - 11520;
    if (lin > 32767) lin = 32767;
    if (lin < -32768) lin = -32768;
    return int'(lin);
  endfunction

  function automatic int med3(input int val_a, input int val_b, input int val_c);
    if ((val_a <= val_b && val_b <= val_c) || (val_c <= val_b && val_b <= val_a)) return val_b;
    if ((val_b <= val_a && val_a <= val_c) || (val_c <= val_a && val_a <= val_b)) return val_a;
    return val_c;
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
    int n_cycles;
    stream_on = 0;
    n_cycles  = 0;
    while (!stream_idle) begin
      @(posedge smp_clk);
      n_cycles++;
      if (n_cycles > 100000) fail("stream did not stop (beat not accepted)");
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
    longint acc, sample_val;
    h0  = code0(first);
    h1  = h0;
    h2  = h0;
    acc = longint'(scaled0(h0)) <<< 8;
    for (int j = first + 1; j <= last; j++) begin
      h2 = h1;
      h1 = h0;
      h0 = code0(j);
      med = med3(h0, h1, h2);
      sample_val = longint'(scaled0(med));
      acc = acc + (((sample_val <<< 8) - acc) >>> shift);
    end
    return int'(acc >>> 8);
  endfunction

  // Quiesce the stream and check OTHER_CNT and the temperature value.
  task automatic check_stream(input string what);
    logic [31:0] other_cnt, sv;
    longint lo, hi;
    int exp_code;
    stop_stream();
    wait_ns(800);
    lo = exp_lo + (seg_doomed ? 0 : seg5);
    hi = exp_hi + (seg_doomed ? 0 : seg5);
    rd(REG_OTHER_CNT, other_cnt);
    check(
        longint'(other_cnt) >= lo && longint'(other_cnt) <= hi, $sformatf(
        "%s: OTHER_CNT %0d, expected %0d..%0d (channel-5 beats delivered)", what, other_cnt, lo, hi
        ));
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
    $display("%s: OTHER_CNT %0d in %0d..%0d, temperature segment %0d beats", what, other_cnt, lo,
             hi, seg0_n);
  endtask

  // Value read while streaming: the median of three consecutive beats of the
  // current segment, never older than the previous such read.
  int sv_prev_j = -1;
  task automatic sample_sense();
    logic [31:0] sv;
    int first, n_before, value, code, beat, last;
    bit found;
    if (rwin || seg0_n < 3 + INFLIGHT_MAX) begin
      rd(REG_STATUS, sv);
      return;
    end
    first = seg0_first;
    rd(REG_SENSE_VALUE, sv);
    if (rwin || seg0_first != first) return;
    last  = s0_last;
    value = int'($signed(sv[15:0]));
    // scaled0 is strictly increasing (6.56 LSB per code): invert near the
    // estimate.
    found = 0;
    code  = 0;
    for (
        int cc = ((value + 11520) * 4096) / 26880 - 1;
        cc <= ((value + 11520) * 4096) / 26880 + 2;
        cc++
    ) begin
      if (!found && cc >= 200 && cc < 4000 && scaled0(cc) == value) begin
        found = 1;
        code  = cc;
      end
    end
    check(found, $sformatf("SENSE_VALUE[0] 0x%04h is no code of the counting pattern", sv[15:0]));
    beat = last - ((code0(last) - code + 3800) % 3800);
    check(beat >= first && beat >= sv_prev_j, $sformatf(
          "SENSE_VALUE[0] code %0d (beat %0d) older than the segment start %0d or the last read %0d",
          code,
          beat,
          first,
          sv_prev_j
          ));
    sv_prev_j = beat;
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

  function automatic bit window(input int on, input int off, input int now);
    if (on < off) return (now >= on) && (now < off);
    if (on > off) return (now >= on) || (now < off);
    return 0;
  endfunction

  function automatic logic [7:0] exp_vec(input int now);
    logic [7:0] vec;
    vec = 0;
    for (int i = 0; i < N_SLOTS; i++) begin
      if (ent_live[i] && ent_info[i] == 1 && window(ent_on[i], ent_off[i], now))
        vec[ent_dev[i]] = 1;
      if (ent_live[i] && ent_info[i] == 2 && fz_lat[i] && window(ent_on[i], fz_eoff[i], now))
        vec[ent_dev[i]] = 1;
    end
    return vec;
  endfunction

  // AUTO outputs 0..5 follow the vector when time and vector are valid, else
  // their safe level; output 6 is ON, output 7 OFF.
  function automatic logic [7:0] exp_feed(input logic [7:0] vec, input bit valid);
    logic [7:0] feed;
    feed = valid ? vec : OUT_SAFE_V;
    feed[6] = 1'b1;
    feed[7] = 1'b0;
    return feed;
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
    int now_sod;
    bit valid;
    rd_time(raw);
    valid   = raw[31];
    now_sod = tod2sod(raw[16:0]);
    rd(REG_OUT_STATE, os);
    check(time_valid_out === raw[31], $sformatf(
          "%s: o_time_valid %b, TIME_NOW valid %b", what, time_valid_out, raw[31]));
    if (!prog_ok) begin
      check_eq(os & 32'h0000_FFFF, 0, $sformatf("%s: OUT_STATE[15:0] unprogrammed", what));
      check_eq({24'd0, feed_en}, 0, $sformatf("%s: o_feed_en unprogrammed", what));
      return;
    end
    vec = valid ? exp_vec(now_sod) : 8'd0;
    fe  = exp_feed(vec, valid);
    check_eq(os, {15'd0, valid, vec, fe}, $sformatf(
             "%s: OUT_STATE at %0d (valid %0d)", what, now_sod, valid));
    check_eq({24'd0, feed_en}, {24'd0, fe}, $sformatf("%s: o_feed_en at %0d", what, now_sod));
  endtask

  // ---------------------------------------------------------------------------
  // Time-valid gating of the AUTO outputs (units chapter, feed_outputs: AUTO
  // follows the vector only while sched_en, time valid and vec_valid, else
  // the safe level). o_time_valid is the feed_regs register that also drives
  // feed_outputs, and feed_outputs is one register stage, so the AUTO
  // outputs reach their safe levels at the first core edge after the edge at
  // which o_time_valid falls: the bound is GATE_CYC_MAX = 1 core cycle. The
  // scheduler's vec_valid falls one cycle later still, so an output stage
  // that ignored time valid would be one cycle late and fail here. Checked
  // at every fall while the core is out of reset and programmed; a fall
  // counts as observed when an AUTO output had to change.
  // ---------------------------------------------------------------------------
  localparam int GATE_CYC_MAX = 1;
  localparam logic [7:0] AUTO_MASK = 8'h3F;
  int n_gate_falls = 0;  // o_time_valid falls checked
  int n_gate_observed = 0;  // of which an AUTO output left its vector value
  int max_gate_cyc = -1;  // slowest observed fall -> safe levels, core cycles
  bit gate_tv_q = 0;
  bit gate_pending = 0;
  int gate_cyc = 0;
  logic [7:0] gate_safe;
  logic [7:0] gate_before;

  always @(negedge clk) begin
    gate_safe = exp_feed(8'd0, 1'b0);
    if (gate_pending) begin
      if (rst_n !== 1'b1 || !prog_ok || time_valid_out !== 1'b0) begin
        gate_pending = 0;
      end else begin
        gate_cyc++;
        if (feed_en === gate_safe) begin
          gate_pending = 0;
          n_gate_observed++;
          n_checks++;
          if (gate_cyc > max_gate_cyc) max_gate_cyc = gate_cyc;
        end else if (gate_cyc >= GATE_CYC_MAX) begin
          fail($sformatf(
               "o_feed_en %b, %0d core cycle(s) after o_time_valid fell (was %b): expected the safe levels %b within %0d cycle",
               feed_en,
               gate_cyc,
               gate_before,
               gate_safe,
               GATE_CYC_MAX
               ));
        end
      end
    end
    if (rst_n === 1'b1 && prog_ok && gate_tv_q === 1'b1 && time_valid_out === 1'b0) begin
      // The output register still holds the value formed while valid.
      n_gate_falls++;
      gate_before = feed_en;
      if (((feed_en ^ gate_safe) & AUTO_MASK) != 0) begin
        gate_pending = 1;
        gate_cyc = 0;
      end
    end
    gate_tv_q = (time_valid_out === 1'b1);
  end

  // Last rising edge of the timebase clock (clock-stop phase).
  longint last_tb_edge_ps = 0;
  always @(posedge tb_clk) last_tb_edge_ps = $time;

  // ---------------------------------------------------------------------------
  // AXI4-Lite traffic that a core reset may cut: the transfer in flight is
  // abandoned and the master's outputs return to idle (the model has no
  // reset handling of its own).
  // ---------------------------------------------------------------------------
  bit axi_busy = 0;
  bit c3_req = 0;  // traffic: issue a PRESCALE write next
  bit c3_sent = 0;  // that write has been answered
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
    logic [31:0] rdata;
    int op;
    op = trnd(8);
    axi_busy = 1;
    case (op)
      0, 1, 2: time_burst(1 + trnd(4));
      3: rd(REG_STATUS, rdata);
      4: begin
        rd(tbl_addr(ent_idx[0], 0), rdata);
        if (prog_ok && ent_live[0])
          check_eq(rdata, entry_word(1, 0, ent_dev[0], ent_on[0]), "table ON word under traffic");
      end
      5: sample_sense();
      6: rd(REG_OTHER_CNT, rdata);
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
    int n_reads;
    n_reads = 0;
    do begin
      rd(REG_STATUS, st);
      n_reads++;
      if (n_reads > 600)
        fail($sformatf("%s: inputs not healthy / SAFE_FEED still in use: STATUS 0x%03h", what, st));
    end while (!(st[ST_T_HEALTHY] && st[ST_O_HEALTHY] && !st[ST_SAFE_ACTIVE]));
  endtask

  task automatic wait_time_invalid(input string what, input int max_ns);
    int n_cycles;
    n_cycles = 0;
    while (time_valid_out !== 1'b0) begin
      @(posedge clk);
      n_cycles++;
      if (n_cycles > max_ns * 4 / 10)
        fail($sformatf("%s: o_time_valid still 1 after %0d ns", what, max_ns));
    end
  endtask

  task automatic check_table_zero(input string what);
    int entry;
    for (int i = 0; i < N_SLOTS; i++)
      for (int w = 0; w < 3; w++)
        chk_rd(tbl_addr(ent_idx[i], w), 0, 32'hFFFF_FFFF, $sformatf(
               "%s: entry %0d word %0d", what, ent_idx[i], w));
    for (int i = 0; i < 4; i++) begin
      entry = trnd(256);
      for (int w = 0; w < 3; w++)
      chk_rd(tbl_addr(entry, w), 0, 32'hFFFF_FFFF, $sformatf(
             "%s: entry %0d word %0d", what, entry, w));
    end
  endtask

  // Register map reset values after a core reset (registers chapter).
  task automatic check_defaults(input string what);
    chk_rd(REG_CTRL, 0, 32'hFFFF_FFFF, {what, ": CTRL"});
    chk_rd(REG_IRQ_ENABLE, 0, 32'hFFFF_FFFF, {what, ": IRQ_ENABLE"});
    // safe_active resets to 1 (fuzzy chapter), so SAFE_FEED reads 0 until a
    // later return to SAFE_FEED; OVERRUN may be set by a second that ends
    // during the first scan.
    chk_rd(REG_IRQ_STATUS, 0, ~(32'h1 << IRQ_OVERRUN), {what, ": IRQ_STATUS"});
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
    int sod_before, sod_after, dly, n_polls;
    longint t_before, t_after, adv_max;
    check_outputs({what, ": before"});
    time_burst(4);
    sod_before = tc_sod;
    t_before   = tc_ps;
    // A divisor command (same value) in flight at the reset: the traffic
    // issues it on request, the reset follows its response by 0..40 ns,
    // inside the C3 round trip. The timebase either applies it or not; the
    // time keeps running either way.
    wait_cmd_idle();
    c3_req = 0;
    c3_sent = 0;
    dly = 5 + trnd(120);
    fork
      begin : a_traffic
        forever begin
          if (c3_req) begin
            wr(REG_PRESCALE, DIV_RUN);
            tc_note_div(DIV_RUN);
            c3_req  = 0;
            c3_sent = 1;
          end
          axi_random_op();
        end
      end
    join_none
    wait_ns(dly);
    n_polls = 0;
    while (!axi_busy) begin
      @(posedge clk);
      n_polls++;
      if (n_polls > 1000) fail({what, ": bus traffic did not start"});
    end
    #(1000 + trnd(9000));
    c3_req  = 1;
    n_polls = 0;
    while (!c3_sent) begin
      @(posedge clk);
      n_polls++;
      if (n_polls > 20000) fail({what, ": PRESCALE write before the reset not answered"});
    end
    #(trnd(40_000));
    rst_n = 1'b0;
    // Observed at the reset: the register block still waits for the C3
    // acknowledge (internal STATUS.CMD_BUSY term, read only for the cover).
    if (u_dut.u_regs.cmd_busy === 1'b1) cov_core_rst_c3++;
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
      longint delay_ns;
      delay_ns = (longint'(u_mon.last_safe_rise_time) - t_rst) / 1000;
      if (delay_ns > max_stale_safe_ns) max_stale_safe_ns = delay_ns;
      check(delay_ns <= STALE_CYC * 25 / 10 + 500, $sformatf(
            "sample reset: SAFE_FEED %0d ns after the sample-domain reset (STALE_LIMIT %0d cycles)",
            delay_ns,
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
    int n_cycles;
    bit core_first;
    wait_healthy("backpressure: before");
    s0 = u_axis.n_stall;
    rst_n = 1'b0;
    if (stream_on && tvalid === 1'b1) cov_core_rst_traffic++;
    core_reset_forget();
    n_cycles = 0;
    while (u_axis.n_stall < s0 + 20) begin
      @(posedge smp_clk);
      n_cycles++;
      if (n_cycles > 1000) fail("backpressure: tready did not fall with the core in reset");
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
      int n_reads;
      n_reads = 0;
      do begin
        rd_time(raw);
        n_reads++;
        if (n_reads > 800) fail({what, ": time did not roll over to 00:00:xx"});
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
  // (c2) Timebase clock stopped while entries are active (errors chapter,
  // "timebase clock stops"; time chapter, time valid): no snapshot within
  // SNAP_TIMEOUT core cycles makes the time invalid, TIME_LOST and the IRQ
  // are set, AUTO outputs go to their safe levels and the fuzzy latches
  // clear. The timebase is not reset, so after the restart the time is valid
  // again with time_set = 1 and continues from the value it stopped at.
  // ---------------------------------------------------------------------------
  localparam int CORE_PERIOD_PS = 2500;
  localparam int C2_ROUND_TRIP_NS = 200;  // clocks chapter: a snapshot at least every 200 ns
  localparam int C2_ROUND_TRIP_CYC = C2_ROUND_TRIP_NS * 1000 / CORE_PERIOD_PS;

  task automatic phase_tb_clock_stop();
    logic [31:0] fp_word, irqs, raw, stat;
    int slot, dev, eff, dur, before_sod, stopped_sod, after_sod, n_cyc, fall_cyc, adv, adv_max;
    int stop_ns;
    longint t_before, t_stop_set, t_fall_edge, t_restart, t_after;
    bit entries_active;
    slot = 3;
    dev  = ent_dev[slot];
    // Stale inputs: FP in use is SAFE_FEED, so the fuzzy latch is predictable.
    stop_stream();
    wait_ns(STALE_CYC * 25 / 10 + 800);
    rd(REG_FP_IN_USE, fp_word);
    check_eq(fp_word, {15'd0, 1'b1, 16'(SAFE_FP)}, "clock stop: FP_IN_USE with stale inputs");
    set_time_chk(T_BASE + 30);
    wait_valid_chk("clock stop");
    write_entry(slot);
    dur = (ent_off[slot] - ent_on[slot] + SECONDS_PER_DAY) % SECONDS_PER_DAY;
    eff = int'((longint'(dur) * SAFE_FP + 16384) >>> 15);
    fz_eoff[slot] = sod_add(ent_on[slot], eff);
    fz_lat[slot] = 1;
    wait_scan();
    chk_rd(tbl_addr(ent_idx[slot], 2), {1'b1, 14'd0, 17'(fz_eoff[slot])}, 32'hFFFF_FFFF,
           "clock stop: fuzzy latch {LATCHED, EFF_OFF} before the stop");
    check_outputs("clock stop: before the stop");
    wr(REG_IRQ_STATUS, 32'hFF);
    wait_core(4);
    check(irq === 1'b0, "clock stop: o_irq after W1C before the stop");
    time_burst(3);
    before_sod = tc_sod;
    t_before   = tc_ps;
    #(trnd(19991));
    // Timed entry on output 1, fuzzy entry on output 3, midnight-window
    // entry on output 5; outputs 0 and 1 have safe levels that differ.
    entries_active = (feed_en[1] === 1'b1) && (feed_en[dev] === 1'b1) && (feed_en[5] === 1'b1);
    check(entries_active, $sformatf(
          "clock stop: entries not active at the stop (feed_en %b)", feed_en));
    t_stop_set = $time;
    u_clk.tb_clk_stop = 1'b1;
    // Time valid falls SNAP_TIMEOUT core cycles after the last capture. The
    // last capture lies within one C2 round trip of the last timebase edge:
    // no later (only a load made by that edge can still arrive) and no
    // earlier (a snapshot arrives at least every round trip while the clock
    // runs); one more cycle for the time-valid register.
    n_cyc = 0;
    while (time_valid_out !== 1'b0) begin
      @(negedge clk);
      n_cyc++;
      if (n_cyc > SNAP_TIMEOUT + 2 * C2_ROUND_TRIP_CYC + 100)
        fail($sformatf("clock stop: o_time_valid still 1 %0d core cycles after the stop", n_cyc));
    end
    t_fall_edge = longint'($time) - CORE_PERIOD_PS / 2;
    fall_cyc = int'((t_fall_edge - last_tb_edge_ps + CORE_PERIOD_PS - 1) / CORE_PERIOD_PS);
    clk_stop_fall_cyc = fall_cyc;
    $display(
        "clock stop: o_time_valid fell %0d core cycles after the last timebase edge (bounds %0d..%0d)",
        fall_cyc, SNAP_TIMEOUT - C2_ROUND_TRIP_CYC, SNAP_TIMEOUT + C2_ROUND_TRIP_CYC + 1);
    check(fall_cyc >= SNAP_TIMEOUT - C2_ROUND_TRIP_CYC, $sformatf(
          "clock stop: time invalid after %0d core cycles, before SNAP_TIMEOUT %0d minus a round trip",
          fall_cyc,
          SNAP_TIMEOUT
          ));
    check(fall_cyc <= SNAP_TIMEOUT + C2_ROUND_TRIP_CYC + 1, $sformatf(
          "clock stop: time invalid after %0d core cycles, beyond SNAP_TIMEOUT %0d plus a round trip",
          fall_cyc,
          SNAP_TIMEOUT
          ));
    check(last_tb_edge_ps <= t_stop_set + 20_000, "clock stop: timebase clock did not stop");
    wait_core(3);
    // Outputs at the safe levels (also checked cycle by cycle by the gating
    // monitor), IRQ, status, the last snapshot held.
    check(feed_en === exp_feed(8'd0, 1'b0), $sformatf(
          "clock stop: o_feed_en %b, expected the safe levels %b", feed_en, exp_feed(8'd0, 1'b0)));
    rd(REG_IRQ_STATUS, irqs);
    check(irqs[IRQ_TIME_LOST] === 1'b1 && irq === 1'b1, $sformatf(
          "clock stop: TIME_LOST %b o_irq %b", irqs[IRQ_TIME_LOST], irq));
    rd(REG_STATUS, stat);
    check(stat[ST_TIME_VALID] === 1'b0 && stat[ST_TIME_SET] === 1'b1, $sformatf(
          "clock stop: STATUS 0x%03h (expected TIME_VALID 0, TIME_SET 1)", stat));
    rd_time(raw);
    stopped_sod = tod2sod(raw[16:0]);
    check(raw[31] === 1'b0 && raw[30] === 1'b1, $sformatf(
          "clock stop: TIME_NOW 0x%08h (expected not valid, time set)", raw));
    adv = (stopped_sod - before_sod + SECONDS_PER_DAY) % SECONDS_PER_DAY;
    adv_max = int'((t_stop_set - t_before + 300_000) / sec_min_ps) + 1;
    check(adv <= adv_max, $sformatf(
          "clock stop: last snapshot %0d is %0d s after the read %0d before the stop (at most %0d)",
          stopped_sod,
          adv,
          before_sod,
          adv_max
          ));
    // The validity change starts a scan made with the time invalid: every
    // latch clears.
    wait_ns(SCAN_CYCLES_MAX * 25 / 10 + 700);
    fz_lat[slot] = 0;
    chk_rd(tbl_addr(ent_idx[slot], 2), 0, 32'hFFFF_FFFF, "clock stop: fuzzy latch cleared");
    check_outputs("clock stop: AUTO outputs at safe levels");
    // Stopped for several seconds of the running divisor: the time stands.
    stop_ns = 12_000 + trnd(8000);
    wait_ns(stop_ns);
    chk_rd(REG_TIME_NOW, {2'b01, 13'd0, sod2tod(stopped_sod)}, 32'hFFFF_FFFF,
           "clock stop: TIME_NOW stands while the clock is stopped");
    rd(REG_IRQ_STATUS, irqs);
    check(irqs[IRQ_TIME_LOST] === 1'b1, "clock stop: TIME_LOST not sticky");
    wr(REG_IRQ_STATUS, 32'hFF);
    rd(REG_IRQ_STATUS, irqs);
    check(irqs == 0, $sformatf("clock stop: IRQ_STATUS 0x%02h after W1C while stopped", irqs));
    check_outputs("clock stop: outputs while stopped");
    // Restart: valid again within two round trips (the transfer cut by the
    // stop completes, then a fresh snapshot), time_set still 1, the time
    // continues from the value it stopped at.
    t_restart = $time;
    u_clk.tb_clk_stop = 1'b0;
    tc_set(stopped_sod);
    tc_anchor_ps = t_restart;
    n_cyc = 0;
    while (time_valid_out !== 1'b1) begin
      @(negedge clk);
      n_cyc++;
      if (n_cyc > 4 * C2_ROUND_TRIP_CYC) fail("clock stop: time not valid again after the restart");
    end
    clk_stop_rise_ns = int'((longint'($time) - t_restart) / 1000);
    $display("clock stop: stopped %0d ns, o_time_valid high %0d ns after the restart (bound %0d)",
             int'((t_restart - t_stop_set) / 1000), clk_stop_rise_ns, 2 * C2_ROUND_TRIP_NS);
    check(clk_stop_rise_ns <= 2 * C2_ROUND_TRIP_NS, $sformatf(
          "clock stop: time valid %0d ns after the restart (bound %0d)",
          clk_stop_rise_ns,
          2 * C2_ROUND_TRIP_NS
          ));
    rd_time(raw);
    t_after = u_axil.last_r_time;
    after_sod = tod2sod(raw[16:0]);
    adv = (after_sod - stopped_sod + SECONDS_PER_DAY) % SECONDS_PER_DAY;
    adv_max = int'((t_after - t_restart + 300_000) / sec_min_ps) + 1;
    check(raw[31] === 1'b1 && raw[30] === 1'b1 && adv <= adv_max, $sformatf(
          "clock stop: TIME_NOW 0x%08h after the restart: expected valid, set, %0d + 0..%0d s",
          raw,
          stopped_sod,
          adv_max
          ));
    chk_rd(REG_PRESCALE, DIV_RUN, 32'hFFFF_FFFF, "clock stop: PRESCALE unchanged");
    rd(REG_IRQ_STATUS, irqs);
    check(irqs[IRQ_TIME_LOST] === 1'b0, "clock stop: TIME_LOST set again by the restart");
    // The running divisor still applies: the reads chain at DIV_RUN seconds.
    time_burst(20);
    // The latch forms again at the first valid scan inside the window.
    fz_lat[slot] = window(ent_on[slot], ent_off[slot], tc_sod);
    wait_scan();
    chk_rd(tbl_addr(ent_idx[slot], 2), fz_lat[slot] ? {1'b1, 14'd0, 17'(fz_eoff[slot])} : 32'd0,
           32'hFFFF_FFFF, "clock stop: latch after the restart");
    check_outputs("clock stop: recovered");
    if (entries_active && fall_cyc > 0) cov_tb_clk_stop++;
    clear_entry(slot);
    fz_lat[slot] = 0;
    wr(REG_IRQ_STATUS, 32'hFF);
    start_stream();
    wait_healthy("clock stop: stream back");
    n_recoveries++;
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
  // Reset input edges of the current iteration (module scope: written by the
  // forked branches).
  longint t_assert [3];
  longint t_release[3];

  task automatic overlap_iter(input int it, input logic [2:0] mask);
    longint off_ps [3];
    longint hold_ps[3];
    longint min_ps [3];
    longint common_start, common_end, last_off;
    int n_overlap_pairs;
    logic [31:0] raw, irqs;
    int n_polls, new_sod;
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
    // The first iteration of each mask holds every reset until after the
    // last one is asserted, so that each overlap is seen at least once.
    if (it < 4) begin
      last_off = 0;
      for (int d = 0; d < 3; d++) if (mask[d] && off_ps[d] > last_off) last_off = off_ps[d];
      for (int d = 0; d < 3; d++)
      if (mask[d] && off_ps[d] + hold_ps[d] <= last_off)
        hold_ps[d] = last_off - off_ps[d] + min_ps[d] + trnd(100_000);
    end
    for (int d = 0; d < 3; d++) begin
      t_assert[d]  = 0;
      t_release[d] = 0;
    end
    wr(REG_IRQ_STATUS, 32'hFF);
    tv_before = time_valid_out;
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
          t_assert[0] = $time;
          disable f_traffic;
          if (stream_on) cov_core_rst_traffic++;
          if (axi_busy) cov_core_rst_axi++;
          core_reset_forget();
          axil_abort();
          traffic_done = 1;
          #(hold_ps[0]);
          rst_n = 1'b1;
          t_release[0] = $time;
        end
      end
      begin
        if (mask[1]) begin
          #(off_ps[1]);
          if (tvalid === 1'b1) cov_smp_rst_traffic++;
          if (tvalid === 1'b1 && tready !== 1'b1) cov_smp_rst_bp++;
          smp_rst_n   = 1'b0;
          t_assert[1] = $time;
          #(hold_ps[1]);
          smp_rst_n = 1'b1;
          t_release[1] = $time;
        end
      end
      begin
        if (mask[2]) begin
          #(off_ps[2]);
          if (stream_on || axi_busy) cov_tb_rst_traffic++;
          if (feed_en[1] && prog_ok) cov_tb_mid_entry++;
          tb_rst_n = 1'b0;
          t_assert[2] = $time;
          tc_tb_reset();
          #(hold_ps[2]);
          tb_rst_n = 1'b1;
          t_release[2] = $time;
        end
      end
    join
    // Overlap as observed: the reset inputs were low together.
    n_overlap_pairs = 0;
    for (int d = 0; d < 3; d++)
      for (int e = d + 1; e < 3; e++)
        if (mask[d] && mask[e] && t_assert[d] < t_release[e] && t_assert[e] < t_release[d])
          n_overlap_pairs++;
    common_start = 0;
    common_end   = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int d = 0; d < 3; d++) begin
      if (mask[d] && t_assert[d] > common_start) common_start = t_assert[d];
      if (mask[d] && t_release[d] < common_end) common_end = t_release[d];
    end
    if (mask == 3'b111 && common_start < common_end) cov_overlap3++;
    else if (n_overlap_pairs > 0) cov_overlap2++;
    if (mask == 3'b111 && common_start < common_end)
      $display("%s: %0d overlapping reset pairs, all three together", what, n_overlap_pairs);
    else $display("%s: %0d overlapping reset pair(s)", what, n_overlap_pairs);
    traffic_stop = 1;
    n_polls = 0;
    while (!traffic_done) begin
      @(posedge clk);
      n_polls++;
      if (n_polls > 20000) fail({what, ": bus traffic did not stop"});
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
    $display("phase: timebase clock stopped with entries active");
    phase_tb_clock_stop();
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
    $display(
        "top_resets: timebase clock stop to invalid %0d core cycles (SNAP_TIMEOUT %0d), restart to valid %0d ns",
        clk_stop_fall_cyc, SNAP_TIMEOUT, clk_stop_rise_ns);
    $display(
        "top_resets: time-valid gating: falls=%0d observed=%0d max_cycles_to_safe=%0d (bound %0d)",
        n_gate_falls, n_gate_observed, max_gate_cyc, GATE_CYC_MAX);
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
    $display("cover: timebase_clock_stop=%0d time_valid_gating=%0d", cov_tb_clk_stop,
             n_gate_observed);
    $display("FIGURE tb_clock_stop_to_invalid_cycles=%0d bound=%0d..%0d", clk_stop_fall_cyc,
             SNAP_TIMEOUT - C2_ROUND_TRIP_CYC, SNAP_TIMEOUT + C2_ROUND_TRIP_CYC + 1);
    $display("FIGURE time_invalid_to_safe_outputs_cycles=%0d bound=%0d falls=%0d", max_gate_cyc,
             GATE_CYC_MAX, n_gate_observed);
    $display("torn_reads=%0d", n_torn);
    if (n_torn > 0) fail($sformatf("%0d torn TIME_NOW reads", n_torn));
    if (u_axis.n_stall == 0 || n_bp == 0) fail("cover: no stream backpressure observed");
    if (cov_tb_mid_entry == 0) fail("cover: no timebase reset in the middle of an active entry");
    if (cov_rollover_active == 0) fail("cover: no midnight rollover with an active entry");
    if (cov_core_rst_traffic == 0 || cov_core_rst_axi == 0)
      fail("cover: no core reset during stream and bus traffic");
    if (cov_core_rst_c3 == 0) fail("cover: no core reset with a C3 command in flight");
    if (cov_smp_rst_traffic == 0 || cov_smp_rst_bp == 0)
      fail("cover: no sample reset during streaming / under backpressure");
    if (cov_tb_rst_traffic == 0) fail("cover: no timebase reset during traffic");
    if (cov_busy_reject == 0) fail("cover: no C3 busy rejection");
    if (cov_cmd_after_tb_rst == 0) fail("cover: no command completed after a timebase reset");
    if (cov_overlap2 == 0 || cov_overlap3 == 0) fail("cover: overlapping resets not exercised");
    if (n_exact_stream == 0 || n_value_checks == 0) fail("cover: no exact stream check");
    if (cov_tb_clk_stop == 0) fail("cover: no timebase clock stop with active entries");
    if (n_gate_observed == 0) fail("cover: no time-valid fall with an AUTO output to change");
    $display("PASS top_resets (seed %0d, %0d checks)", seed, n_checks);
    $finish;
  end
endmodule
