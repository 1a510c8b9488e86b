// Top-level schedule test: timed and fuzzy entries programmed over AXI4-Lite,
// time set through the command crossing with a short divisor, every o_feed_en
// edge checked at its second against a schedule model written here from the
// schedule chapter (validation, window, fuzzy latch, OR per output, output
// modes, safe levels); skip counters, STATE words and midnight rollover.
`timescale 1ps / 1ps

module tb_top_schedule;
  `include "tb_top_common.svh"

  localparam int DIV = 200;  // timebase cycles per second: 4 us
  localparam int DAY = 86400;
  localparam int NE = 256;
  // A scan ends at most 1.32 us after the time reaches the core; mid-second
  // work starts after that and ends well before the next second.
  localparam longint MID_LO_PS = 1_800_000;
  localparam longint MID_HI_PS = 2_300_000;
  localparam int T0 = 36000;  // 10:00:00, timed phase
  localparam int T1 = 72000;  // 20:00:00, fuzzy phase
  localparam int T2 = 54000;  // 15:00:00, writes during scans
  localparam int T3 = 10800;  // 03:00:00, writes racing the scanner
  localparam int RACE_FIRST = 64;  // fuzzy entries 64..159 in the race
  localparam int RACE_N = 96;

  // ---------------------------------------------------------------------------
  // Schedule model (schedule chapter), all 256 entries
  // ---------------------------------------------------------------------------
  logic [31:0] m_on[NE];
  logic [31:0] m_off[NE];
  logic [31:0] m_state[NE];
  logic [7:0] m_vec = '0;
  bit m_vec_valid = 0;
  int m_fp = 18204;  // SAFE_FEED in use (no samples: both inputs faulted)
  logic [15:0] m_mode = '0;
  logic [7:0] m_safe = '0;
  bit m_sched_en = 0;
  int m_skip_scan[N_SKIP];  // skipped entries per reason in the last scan
  int n_model_scans = 0;
  int n_latches = 0;

  // Observation of the time (TIME_NOW polled between bus operations).
  bit obs_valid = 0;
  int obs_t = 0;
  longint unsigned obs_time = 0;
  bit set_pending = 0;
  int set_target = 0;

  // Expected outputs: settled now, and after the current second's scan.
  logic [7:0] exp_settled = '0;
  logic [7:0] exp_pending = '0;
  int edge_rd = 0;

  // Figures and cover points.
  int n_seconds = 0;
  int n_time_sets = 0;
  int n_edges_checked = 0;
  int n_settles = 0;
  int n_polls = 0;
  int n_state_checks = 0;
  int cov_rollover = 0;
  int cov_on_eq_off = 0;
  int cov_skip_dut[N_SKIP];
  int cov_wr_in_scan = 0;
  int cov_latch_clear_wr = 0;
  int cov_modes = 0;
  int cov_safe_invalid = 0;
  int n_dur_file = 0;
  int n_dur_dut = 0;
  longint max_edge_lag_ps = 0;  // scan-driven edges, from the second seen to the edge
  bit measure_lag = 0;

  // Durations from the model's vectors (on off fp eff_off).
  int dur_on[2048];
  int dur_off[2048];
  int dur_fp[2048];
  int dur_eo[2048];

  int unsigned rng_state;
  function automatic int unsigned rnd(input int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    if (range == 0) return 0;
    return rng_state % range;
  endfunction

  function automatic int word_sod(input logic [31:0] w);
    return 3600 * int'(w[16:12]) + 60 * int'(w[11:6]) + int'(w[5:0]);
  endfunction

  function automatic bit window(input int on, input int off, input int t);
    if (on < off) return (t >= on) && (t < off);
    if (on > off) return (t >= on) || (t < off);
    return 0;
  endfunction

  function automatic int eff_off_of(input int on, input int off, input int fp);
    longint dur, eff;
    dur = longint'((off - on + DAY) % DAY);
    eff = (dur * longint'(fp) + 64'd16384) >>> 15;
    return int'((longint'(on) + eff) % DAY);
  endfunction

  // -1 empty, -2 valid, else the first failing check (skip reason).
  function automatic int verdict(input logic [31:0] on_w, input logic [31:0] off_w);
    if (on_w[28:25] == 4'd0 && off_w[28:25] == 4'd0) return -1;
    if (on_w[28:25] != off_w[28:25]) return SKIP_ID_MISMATCH;
    if (on_w[28:25] != INFO_TIMED && on_w[28:25] != INFO_FUZZY) return SKIP_ID_RESERVED;
    if (on_w[31:29] != 3'd0 || off_w[31:29] != 3'd0) return SKIP_RSVD_BITS;
    if (on_w[24] != 1'b0 || off_w[24] != 1'b1) return SKIP_MODIFIER;
    if (on_w[23:17] != off_w[23:17]) return SKIP_DEV_MISMATCH;
    if (on_w[23:17] >= N_OUT) return SKIP_DEV_RANGE;
    if (on_w[16:12] > 23 || on_w[11:6] > 59 || on_w[5:0] > 59) return SKIP_TIME_RANGE;
    if (off_w[16:12] > 23 || off_w[11:6] > 59 || off_w[5:0] > 59) return SKIP_TIME_RANGE;
    return -2;
  endfunction

  // One scan of the whole table at time t (valid v) with the FP in use.
  task automatic model_scan(input bit v, input int t);
    logic [7:0] vec;
    int r, on, off, eo, dev;
    bit act, inw;
    vec = '0;
    for (int k = 0; k < N_SKIP; k++) m_skip_scan[k] = 0;
    for (int n = 0; n < NE; n++) begin
      act = 0;
      if (!v) begin
        m_state[n] = '0;
      end else begin
        r = verdict(m_on[n], m_off[n]);
        if (r != -2) begin
          if (r >= 0) m_skip_scan[r]++;
          m_state[n] = '0;
        end else begin
          on  = word_sod(m_on[n]);
          off = word_sod(m_off[n]);
          dev = int'(m_on[n][23:17]);
          if (on == off && t == on) cov_on_eq_off++;
          inw = window(on, off, t);
          if (m_on[n][28:25] == INFO_TIMED) begin
            act = inw;
            m_state[n] = '0;
          end else if (!m_state[n][31]) begin
            if (inw) begin
              eo = eff_off_of(on, off, m_fp);
              m_state[n] = {1'b1, 14'd0, 17'(eo)};
              act = window(on, eo, t);
              n_latches++;
            end
          end else begin
            if (inw) act = window(on, int'(m_state[n][16:0]), t);
            else m_state[n] = '0;
          end
          if (act) vec[dev] = 1'b1;
        end
      end
    end
    m_vec = vec;
    m_vec_valid = v;
    n_model_scans++;
  endtask

  // Output unit (units chapter): mode, schedule enable, time and vector valid.
  function automatic logic [7:0] out_fn(input bit tv);
    logic [7:0] o;
    for (int i = 0; i < N_OUT; i++) begin
      case (m_mode[2*i+:2])
        2'd0: o[i] = (m_sched_en && tv && m_vec_valid) ? m_vec[i] : m_safe[i];
        2'd1: o[i] = 1'b1;
        default: o[i] = 1'b0;
      endcase
    end
    return o;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks: o_feed_en equals the expected value, and every edge since
  // the last settle point is the one transition per changed bit, recorded in
  // the second it belongs to.
  // ---------------------------------------------------------------------------
  task automatic settle(input logic [7:0] e, input bit tod_chk);
    int cnt  [N_OUT];
    bit lastv[N_OUT];
    int b;
    for (int i = 0; i < N_OUT; i++) begin
      cnt[i]   = 0;
      lastv[i] = 0;
    end
    for (int k = edge_rd; k < u_mon.n_edges; k++) begin
      b = u_mon.edge_bit[k];
      cnt[b]++;
      lastv[b] = u_mon.edge_val[k];
      n_edges_checked++;
      if (tod_chk) begin
        check(u_mon.edge_tod[k] == int'(tb_tod), $sformatf(
              "o_feed_en[%0d] edge to %0d recorded at second %0d, expected in second %0d",
              b,
              u_mon.edge_val[k],
              u_mon.edge_tod[k],
              tb_tod
              ));
        if (measure_lag && longint'(u_mon.edge_time[k]) - longint'(obs_time) > max_edge_lag_ps)
          max_edge_lag_ps = longint'(u_mon.edge_time[k]) - longint'(obs_time);
      end
    end
    edge_rd = u_mon.n_edges;
    for (int i = 0; i < N_OUT; i++) begin
      if (e[i] != exp_settled[i])
        check(cnt[i] == 1 && lastv[i] == e[i], $sformatf(
              "o_feed_en[%0d]: expected one edge to %0d at second %0d, saw %0d edges",
              i,
              e[i],
              tb_tod,
              cnt[i]
              ));
      else
        check(cnt[i] == 0, $sformatf(
              "o_feed_en[%0d]: expected no edge at second %0d (stays %0d), saw %0d edges",
              i,
              tb_tod,
              e[i],
              cnt[i]
              ));
    end
    check_eq(32'(feed_en), 32'(e), $sformatf(
             "o_feed_en at second %0d (valid %0d)", tb_tod, obs_valid));
    exp_settled = e;
    n_settles++;
    if (u_mon.n_edges > 3000) begin
      u_mon.clear_edges();
      edge_rd = 0;
    end
  endtask

  // A new time value was read from TIME_NOW.
  task automatic new_time(input bit v, input int t);
    if (obs_valid && !v) begin
      // Time lost: the outputs follow time_valid at once; the caller settled
      // them before the timebase reset.
      wait_core(16);
      model_scan(0, t);
      exp_pending = out_fn(0);
      settle(exp_pending, 0);
      cov_safe_invalid++;
    end else begin
      measure_lag = 1;
      settle(exp_pending, 1);
      measure_lag = 0;
      if (v) begin
        if (set_pending && t == set_target) begin
          set_pending = 0;
          n_time_sets++;
        end else if (!obs_valid) begin
          fail($sformatf("time became valid at %0d without a time set", t));
        end else if (t == sod_add(obs_t, 1)) begin
          if (obs_t == DAY - 1 && t == 0) cov_rollover++;
          n_seconds++;
        end else begin
          fail($sformatf(
               "time jumped from %0d to %0d (set pending %0d to %0d)",
               obs_t,
               t,
               set_pending,
               set_target
               ));
        end
      end
      tb_tod = 17'(t);
      model_scan(v, t);
      exp_pending = out_fn(v);
    end
    obs_valid = v;
    obs_t = t;
    obs_time = $time;
  endtask

  task automatic observe();
    bit v;
    int t;
    logic [31:0] raw;
    read_time(v, t, raw);
    n_polls++;
    if (v != obs_valid || t != obs_t) new_time(v, t);
  endtask

  task automatic run_until(input int target);
    int n;
    n = 0;
    while (!(obs_valid && obs_t == target)) begin
      observe();
      n++;
      if (n > 200000) fail($sformatf("time did not reach %0d (now %0d)", target, obs_t));
    end
  endtask

  task automatic run_seconds(input int count);
    run_until(sod_add(obs_t, count));
  endtask

  // Wait until the current second's scan is over and enough of the second
  // is left for a few bus operations.
  task automatic mid_second();
    int n;
    n = 0;
    forever begin
      observe();
      if ($time - obs_time >= MID_LO_PS && $time - obs_time <= MID_HI_PS) break;
      n++;
      if (n > 200000) fail("mid_second: no usable point in the second");
    end
  endtask

  task automatic settle_now();
    settle(exp_pending, 1);
    check(time_valid_out == obs_valid, $sformatf(
          "o_time_valid %0d, TIME_NOW valid %0d", time_valid_out, obs_valid));
    check(safe_active_out == 1'b1, "o_safe_active = 0 with no samples streamed");
  endtask

  // ---------------------------------------------------------------------------
  // Bus operations that the model follows
  // ---------------------------------------------------------------------------
  task automatic tbl_write(input int n, input int word, input logic [31:0] w);
    wr(tbl_addr(n, word), w);
    if (word == 0) m_on[n] = w;
    else m_off[n] = w;
    m_state[n] = '0;
  endtask

  task automatic put_entry(input int n, input logic [31:0] on_w, input logic [31:0] off_w);
    tbl_write(n, 0, on_w);
    tbl_write(n, 1, off_w);
  endtask

  task automatic put_simple(input int n, input int info, input int dev, input int on,
                            input int off);
    put_entry(n, entry_word(info, 0, dev, on), entry_word(info, 1, dev, off));
  endtask

  task automatic cfg_write(input logic [12:0] addr, input logic [31:0] data);
    settle_now();
    wr(addr, data);
    if (addr == REG_OUT_MODE) m_mode = data[15:0];
    else if (addr == REG_OUT_SAFE) m_safe = data[7:0];
    else if (addr == REG_CTRL) m_sched_en = data[0];
    wait_core(8);
    exp_pending = out_fn(obs_valid);
    settle(exp_pending, 1);
    cov_modes++;
  endtask

  task automatic set_safe_feed(input int value);
    int stored;
    logic [31:0] d;
    wr(REG_SAFE_FEED, 32'(value));
    stored = (value > 32768) ? 32768 : value;
    m_fp   = stored;
    rd(REG_SAFE_FEED, d);
    check_eq(d, 32'(stored), $sformatf("SAFE_FEED after writing %0d", value));
    rd(REG_FP_IN_USE, d);
    check_eq(d, {15'd0, 1'b1, 16'(stored)}, "FP_IN_USE (no samples: SAFE_FEED, safe_active 1)");
  endtask

  task automatic check_state(input int n, input string msg);
    logic [31:0] d;
    rd(tbl_addr(n, 2), d);
    n_state_checks++;
    check_eq(d, m_state[n], $sformatf("%s: STATE of entry %0d at second %0d", msg, n, obs_t));
  endtask

  task automatic check_out_state();
    logic [31:0] d;
    rd(REG_OUT_STATE, d);
    check_eq(d, {15'd0, m_vec_valid, m_vec, exp_pending}, $sformatf(
             "OUT_STATE at second %0d (valid %0d)", obs_t, obs_valid));
  endtask

  // Time set through TIME_SET (C3); issued in the middle of a second.
  task automatic set_time_cmd(input int target);
    logic [1:0] resp;
    if (obs_valid && (target == obs_t))
      fail($sformatf("test error: time set to the current second %0d", target));
    wait_cmd_idle();
    wr_resp(REG_TIME_SET, {15'd0, sod2tod(target)}, 4'hF, resp);
    check(resp == RESP_OKAY, $sformatf("TIME_SET %0d: response %b", target, resp));
    set_pending = 1;
    set_target  = target;
  endtask

  task automatic jump_to(input int target);
    mid_second();
    set_time_cmd(target);
    run_until(target);
  endtask

  // Counter snapshot: SKIP_CNT[0..6] in cnt_skip, SCAN_CNT in cnt_scans.
  int cnt_skip  [N_SKIP];
  int cnt_scans;
  task automatic read_counters();
    logic [31:0] d;
    for (int r = 0; r < N_SKIP; r++) begin
      rd(REG_SKIP_CNT0 + 13'(4 * r), d);
      cnt_skip[r] = int'(d);
    end
    rd(REG_SCAN_CNT, d);
    cnt_scans = int'(d);
  endtask

  task automatic check_scan_idle(input string msg);
    logic [31:0] st;
    rd(REG_STATUS, st);
    check(!st[ST_SCAN_BUSY], $sformatf("%s: STATUS.SCAN_BUSY set in the middle of a second", msg));
  endtask

  // ---------------------------------------------------------------------------
  // Durations: the model's vectors against the specification's formula
  // ---------------------------------------------------------------------------
  task automatic load_durations();
    int fd, r, a, b, c, d;
    string line;
    fd = $fopen("tests/cases/durations.txt", "r");
    if (fd == 0) fail("cannot open tests/cases/durations.txt (the model's vectors)");
    while (!$feof(
        fd
    )) begin
      line = "";
      r = $fgets(line, fd);
      if (r > 0) begin
        r = $sscanf(line, "%d %d %d %d", a, b, c, d);
        if (r == 4 && n_dur_file < 2048) begin
          dur_on[n_dur_file]  = a;
          dur_off[n_dur_file] = b;
          dur_fp[n_dur_file]  = c;
          dur_eo[n_dur_file]  = d;
          n_dur_file++;
        end
      end
    end
    $fclose(fd);
    if (n_dur_file < 100) fail($sformatf("durations.txt holds %0d cases", n_dur_file));
    for (int k = 0; k < n_dur_file; k++)
      check(eff_off_of(dur_on[k], dur_off[k], dur_fp[k]) == dur_eo[k], $sformatf(
            "durations.txt line %0d: on %0d off %0d fp %0d: file %0d, formula %0d",
            k,
            dur_on[k],
            dur_off[k],
            dur_fp[k],
            dur_eo[k],
            eff_off_of(
                dur_on[k], dur_off[k], dur_fp[k]
            )
            ));
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Safe levels and modes before the time is ever set.
  task automatic phase_invalid_time();
    observe();
    check(!obs_valid, "TIME_NOW valid before any time set");
    settle(out_fn(0), 0);
    check_out_state();
    cfg_write(REG_OUT_SAFE, 32'h0000_00A5);
    cfg_write(REG_CTRL, 32'h1);
    cov_safe_invalid++;
    // out0 ON, out1 OFF, out2 mode 3, out5 ON, others AUTO.
    cfg_write(REG_OUT_MODE, (32'h1 << 0) | (32'h2 << 2) | (32'h3 << 4) | (32'h1 << 10));
    check_out_state();
    cfg_write(REG_OUT_MODE, 32'h0);
    cfg_write(REG_OUT_SAFE, 32'h0000_0000);
  endtask

  // Timed entries on all outputs, OR on one output, on = off, every skip
  // reason (with priority cases) and its counter, modes with valid time.
  task automatic phase_timed();
    logic [31:0] w_on, w_off;
    int skip_a[N_SKIP], skip_b[N_SKIP], scans_a, scans_b, per_scan[N_SKIP];
    logic [31:0] irq;
    for (int k = 0; k < N_OUT; k++) put_simple(k, 1, k, T0 + 1 + k, T0 + 5 + k);
    put_simple(8, 1, 3, T0 + 6, T0 + 10);  // overlaps entry 3: OR
    put_simple(9, 1, 3, T0 + 10, T0 + 12);  // adjacent: no edge at T0+10
    put_simple(10, 1, 6, T0 + 15, T0 + 15);  // on = off, timed
    put_simple(11, 2, 7, T0 + 16, T0 + 16);  // on = off, fuzzy
    // Skipped entries, each with a window that would drive an output.
    put_entry(20, entry_word(1, 0, 0, T0 + 14), entry_word(2, 1, 0, T0 + 20));
    put_entry(21, entry_word(0, 0, 1, T0 + 14), entry_word(1, 1, 1, T0 + 20));
    put_entry(22, entry_word(2, 0, 9, T0 + 14), entry_word(1, 1, 9, T0 + 20));
    put_entry(23, entry_word(3, 0, 2, T0 + 14), entry_word(3, 1, 2, T0 + 20));
    put_entry(24, entry_word(15, 0, 2, T0 + 14) | 32'h2000_0000, entry_word(15, 1, 2, T0 + 20));
    put_entry(25, entry_word(1, 0, 3, T0 + 14) | 32'h8000_0000, entry_word(1, 1, 3, T0 + 20));
    put_entry(26, entry_word(2, 0, 4, T0 + 14), entry_word(2, 1, 4, T0 + 20) | 32'h2000_0000);
    put_entry(27, entry_word(1, 1, 5, T0 + 14), entry_word(1, 1, 5, T0 + 20));
    put_entry(28, entry_word(1, 0, 5, T0 + 14), entry_word(1, 0, 4, T0 + 20));
    put_entry(29, entry_word(1, 0, 6, T0 + 14), entry_word(1, 1, 7, T0 + 20));
    put_entry(30, entry_word(1, 0, 8, T0 + 14), entry_word(1, 1, 8, T0 + 20));
    w_on = entry_word(1, 0, 127, T0 + 14);
    w_on[16:12] = 5'd31;
    put_entry(31, w_on, entry_word(1, 1, 127, T0 + 20));
    w_on = entry_word(1, 0, 0, T0 + 14);
    w_on[16:12] = 5'd24;
    put_entry(32, w_on, entry_word(1, 1, 0, T0 + 20));
    w_off = entry_word(1, 1, 1, T0 + 20);
    w_off[11:6] = 6'd60;
    put_entry(33, entry_word(1, 0, 1, T0 + 14), w_off);
    w_on = entry_word(2, 0, 2, T0 + 14);
    w_on[5:0] = 6'd63;
    put_entry(34, w_on, entry_word(2, 1, 2, T0 + 20));
    set_div(DIV);
    set_time_cmd(T0 - 2);
    run_until(T0 - 2);
    // Counters over a stretch with a fixed table.
    run_until(T0);
    mid_second();
    check_scan_idle("skip counters");
    read_counters();
    for (int r = 0; r < N_SKIP; r++) skip_a[r] = cnt_skip[r];
    scans_a = cnt_scans;
    for (int r = 0; r < N_SKIP; r++) per_scan[r] = m_skip_scan[r];
    check_scan_idle("skip counters");
    // Modes with valid time at T0+5 (outputs 0..4 scheduled on).
    run_until(T0 + 5);
    mid_second();
    check_out_state();
    cfg_write(REG_OUT_SAFE, 32'h0000_005A);
    cfg_write(
        REG_OUT_MODE,
        32'h0000_0000 | (32'h1 << 0) | (32'h2 << 2) | (32'h3 << 4) | (32'h1 << 14) | (32'h2 << 8));
    check_out_state();
    cfg_write(REG_CTRL, 32'h0);  // schedule disabled: AUTO outputs at safe levels
    check_out_state();
    cfg_write(REG_CTRL, 32'h1);
    cfg_write(REG_OUT_MODE, 32'h0);
    check_out_state();
    run_until(T0 + 20);
    mid_second();
    check_scan_idle("skip counters");
    read_counters();
    for (int r = 0; r < N_SKIP; r++) skip_b[r] = cnt_skip[r];
    scans_b = cnt_scans;
    check_scan_idle("skip counters");
    check(scans_b - scans_a == 20, $sformatf(
          "SCAN_CNT advanced by %0d over 20 seconds", scans_b - scans_a));
    for (int r = 0; r < N_SKIP; r++) begin
      check(per_scan[r] == m_skip_scan[r], "test error: table changed during the count");
      check(per_scan[r] > 0, $sformatf("test error: no entry for skip reason %0d", r));
      check(skip_b[r] - skip_a[r] == per_scan[r] * (scans_b - scans_a), $sformatf(
            "SKIP_CNT[%0d] advanced by %0d over %0d scans, expected %0d per scan",
            r,
            skip_b[r] - skip_a[r],
            scans_b - scans_a,
            per_scan[r]
            ));
      cov_skip_dut[r] += skip_b[r] - skip_a[r];
    end
    rd(REG_IRQ_STATUS, irq);
    check(irq[IRQ_SKIP], "IRQ_STATUS.SKIP not set after skipped entries");
    wr(REG_IRQ_STATUS, 32'(1 << IRQ_SKIP));
    run_until(T0 + 22);
  endtask

  // Entries across 23:59:59 -> 00:00:00.
  task automatic phase_midnight();
    mid_second();
    set_safe_feed(18204);
    put_simple(40, 1, 0, DAY - 5, 5);  // 23:59:55 .. 00:00:05
    put_simple(41, 2, 1, DAY - 3, 9);  // fuzzy, dur 12 -> eff 7 -> 00:00:04
    put_simple(42, 1, 2, DAY - 1, 0);  // the last second of the day
    put_simple(43, 1, 3, 0, 2);
    put_simple(44, 2, 4, DAY - 2, DAY - 2);  // on = off at 23:59:58
    set_time_cmd(DAY - 10);
    run_until(DAY - 10);
    run_until(DAY - 3);
    mid_second();
    check_state(41, "midnight fuzzy latch");
    check_state(44, "on = off fuzzy (never latched)");
    run_until(1);
    mid_second();
    check_state(41, "midnight fuzzy latch after rollover");
    run_until(12);
    mid_second();
    check_state(41, "midnight fuzzy after its window");
  endtask

  // Fuzzy latch, effective duration, latch clear on a bus write, FP change
  // while latched, FP = 0, SAFE_FEED saturation.
  task automatic phase_fuzzy();
    mid_second();
    set_safe_feed(16384);
    put_simple(50, 2, 4, T1 + 2, T1 + 15);  // dur 13, eff 7 (6.5 rounds up)
    put_simple(51, 2, 5, T1 + 2, T1 + 12);  // dur 10, eff 5
    set_time_cmd(T1);
    run_until(T1);
    run_until(T1 + 2);
    mid_second();
    check_state(50, "fuzzy latch");
    check_state(51, "fuzzy latch");
    check(m_state[50] == {1'b1, 14'd0, 17'(T1 + 9)}, "model: eff_off of entry 50");
    run_until(T1 + 4);
    mid_second();
    // A bus write to the entry clears its latch in the same cycle.
    tbl_write(50, 0, m_on[50]);
    check_state(50, "latch cleared by a bus write");
    cov_latch_clear_wr++;
    check_state(51, "other latch kept");
    set_safe_feed(40000);  // stored as 32768
    run_until(T1 + 5);
    mid_second();
    check_state(50, "relatched with the new FP");
    check_state(51, "latched FP kept while latched");
    check(m_state[50] == {1'b1, 14'd0, 17'(T1 + 15)}, "model: relatch of entry 50");
    run_until(T1 + 16);
    mid_second();
    set_safe_feed(0);
    put_simple(52, 2, 6, T1 + 18, T1 + 25);  // FP 0: latches, stays off
    run_until(T1 + 18);
    mid_second();
    check_state(52, "FP 0 latch");
    set_safe_feed(10000);
    put_simple(53, 2, 1, T1 + 20, T1 + 40);  // dur 20, eff 6
    run_until(T1 + 26);
    mid_second();
    check_state(52, "latch cleared after the window");
    check_state(53, "FP 10000 latch");
    run_until(T1 + 28);
  endtask

  // Effective off time of cases from the model's vectors, read from STATE.
  task automatic phase_durations();
    int pick[16];
    int n_pick, k, on, off, fp;
    n_pick = 0;
    for (int i = 0; i < 10; i++) begin
      pick[n_pick] = (i * 97 + 21) % n_dur_file;
      n_pick++;
    end
    for (int i = 0; i < 4; i++) begin
      pick[n_pick] = int'(rnd(n_dur_file));
      n_pick++;
    end
    for (int i = 0; i < n_pick; i++) begin
      k   = pick[i];
      on  = dur_on[k];
      off = dur_off[k];
      fp  = dur_fp[k];
      mid_second();
      if (on == obs_t || on == sod_add(obs_t, 1)) begin
        set_time_cmd(sod_add(on, 1000));
        run_until(sod_add(on, 1000));
        mid_second();
      end
      set_safe_feed(fp);
      put_simple(100, 2, 7, on, off);
      set_time_cmd(on);
      run_until(on);
      mid_second();
      check_state(100, $sformatf("durations.txt case %0d (on %0d off %0d fp %0d)", k, on, off, fp));
      check(m_state[100] == ((on == off) ? 32'd0 : {1'b1, 14'd0, 17'(dur_eo[k])}), $sformatf(
            "model state vs durations.txt case %0d", k));
      n_dur_dut++;
    end
  endtask

  // Table writes while the scanner runs; timebase reset in an active entry.
  task automatic phase_scan_writes();
    int slots[5];
    logic [31:0] st0, st1;
    slots[0] = 120;
    slots[1] = 160;
    slots[2] = 200;
    slots[3] = 240;
    slots[4] = 250;
    mid_second();
    set_safe_feed(16384);
    cfg_write(REG_OUT_SAFE, 32'h0000_0096);
    for (int i = 0; i < 5; i++) put_simple(slots[i], 2, 2 + i, T2, T2 + 20);
    set_time_cmd(T2 - 2);
    run_until(T2 - 2);
    run_until(T2);
    // The opening scan of T2 runs now: new OFF words (dur 16, eff 8); the
    // output at T2 is on with the old and the new words alike.
    rd(REG_STATUS, st0);
    for (int i = 0; i < 5; i++) tbl_write(slots[i], 1, entry_word(2, 1, 2 + i, T2 + 16));
    rd(REG_STATUS, st1);
    if (st0[ST_SCAN_BUSY] && st1[ST_SCAN_BUSY]) cov_wr_in_scan++;
    run_until(T2 + 1);
    mid_second();
    for (int i = 0; i < 5; i++) check_state(slots[i], "relatch after a write during the scan");
    run_until(T2 + 3);
    mid_second();
    set_safe_feed(32768);
    run_until(T2 + 4);
    // During the T2+4 scan: rewrite a latched entry and add two timed ones.
    rd(REG_STATUS, st0);
    tbl_write(250, 0, m_on[250]);
    put_simple(60, 1, 0, T2 + 6, T2 + 9);
    put_simple(61, 1, 1, T2 + 6, T2 + 9);
    rd(REG_STATUS, st1);
    if (st0[ST_SCAN_BUSY] && st1[ST_SCAN_BUSY]) cov_wr_in_scan++;
    run_until(T2 + 5);
    mid_second();
    for (int i = 0; i < 5; i++) check_state(slots[i], "latches after a rewrite during the scan");
    run_until(T2 + 7);
    // Timebase reset with entries active: safe levels, all latches cleared.
    timebase_reset_check(T2 + 8);
    run_until(T2 + 18);
  endtask

  task automatic timebase_reset_check(input int resume_at);
    logic [31:0] d;
    int n;
    mid_second();
    settle_now();
    tb_rst_n = 1'b0;
    wait_ns(300);
    tb_rst_n = 1'b1;
    n = 0;
    while (obs_valid) begin
      observe();
      n++;
      if (n > 10000) fail("time stayed valid after a timebase reset");
    end
    check(feed_en == out_fn(0), $sformatf(
          "o_feed_en %b at invalid time, safe levels %b", feed_en, m_safe));
    rd(REG_IRQ_STATUS, d);
    check(d[IRQ_TIME_LOST], "IRQ_STATUS.TIME_LOST not set after a timebase reset");
    wr(REG_IRQ_STATUS, 32'(1 << IRQ_TIME_LOST));
    wait_ns(2000);
    observe();
    settle_now();
    check_out_state();
    // No scan while the time stays invalid: read the whole table.
    for (int e = 0; e < NE; e++) begin
      check_state(e, "after time lost");
      rd(tbl_addr(e, 0), d);
      check_eq(d, m_on[e], $sformatf("ON word of entry %0d", e));
      rd(tbl_addr(e, 1), d);
      check_eq(d, m_off[e], $sformatf("OFF word of entry %0d", e));
    end
    observe();
    settle_now();
    // The timebase restarted with the default divisor.
    set_div(DIV);
    set_time_cmd(resume_at);
    run_until(resume_at);
  endtask

  // Bus writes racing the scanner: 96 fuzzy entries open at T3; during the
  // opening scan their OFF words are rewritten in index order (one write
  // every few cycles while the scanner moves about five entries in the same
  // time), so that some writes land on an entry read but not yet written
  // back. Such a STATE write must be cancelled: every entry latches from its
  // new words (on the next scan at the latest), whichever way the race went.
  task automatic phase_race();
    logic [31:0] st0, st1;
    mid_second();
    set_safe_feed(16384);
    for (int k = 0; k < RACE_N; k++) begin
      put_simple(RACE_FIRST + k, 2, 7, T3, T3 + 20);  // dur 20: eff 10
      if (k % 8 == 7) mid_second();
    end
    set_time_cmd(T3 - 2);
    run_until(T3 - 2);
    run_until(T3);
    rd(REG_STATUS, st0);
    for (int k = 0; k < RACE_N; k++)
      tbl_write(RACE_FIRST + k, 1, entry_word(2, 1, 7, T3 + 16));  // dur 16: eff 8
    rd(REG_STATUS, st1);
    if (st0[ST_SCAN_BUSY]) cov_wr_in_scan++;
    for (int s = 0; s < 3; s++) begin
      run_until(T3 + 1 + s);
      mid_second();
      for (int k = 32 * s; k < 32 * s + 32; k++)
      check_state(RACE_FIRST + k, "fuzzy entry after a write racing the scanner");
    end
    run_until(T3 + 20);
    for (int s = 0; s < 3; s++) begin
      mid_second();
      for (int k = 32 * s; k < 32 * s + 32; k++)
      check_state(RACE_FIRST + k, "fuzzy entry after its window");
      run_seconds(1);
    end
  endtask

  // Random entries and random mid-second changes on the fixed seed.
  task automatic random_entry(input int base, output logic [31:0] on_w, output logic [31:0] off_w);
    int kind, info, dev, on, dur, m;
    kind = int'(rnd(100));
    info = (rnd(2) == 0) ? 1 : 2;
    dev = int'(rnd(N_OUT));
    on = sod_add(base, int'(rnd(45)));
    dur = (rnd(10) == 0) ? 0 : 1 + int'(rnd(14));
    on_w = entry_word(info, 0, dev, on);
    off_w = entry_word(info, 1, dev, sod_add(on, dur));
    if (kind < 8) begin
      on_w  = '0;
      off_w = '0;
    end else if (kind >= 75) begin
      m = int'(rnd(9));
      case (m)
        0: off_w[28:25] = 4'((info == 1) ? 2 : 1);
        1: begin
          on_w[28:25]  = 4'(3 + rnd(13));
          off_w[28:25] = on_w[28:25];
        end
        2: on_w[31:29] = 3'(1 + rnd(7));
        3: off_w[31:29] = 3'(1 + rnd(7));
        4: on_w[24] = 1'b1;
        5: off_w[24] = 1'b0;
        6: off_w[23:17] = 7'((dev + 1 + rnd(7)) % 8);
        7: begin
          on_w[23:17]  = 7'(8 + rnd(120));
          off_w[23:17] = on_w[23:17];
        end
        default: begin
          if (rnd(2) == 0) on_w[16:12] = 5'(24 + rnd(8));
          else off_w[5:0] = 6'(60 + rnd(4));
        end
      endcase
    end
  endtask

  int n_rand_entries = 0;
  int n_rand_edges = 0;
  task automatic phase_random();
    int tr, n, e, edges0;
    logic [31:0] on_w, off_w;
    edges0 = n_edges_checked;
    tr = (rnd(3) == 0) ? DAY - 25 : 3600 + int'(rnd(70000));
    mid_second();
    for (int k = 0; k < 40; k++) begin
      random_entry(tr, on_w, off_w);
      put_entry(int'(rnd(NE)), on_w, off_w);
      n_rand_entries++;
      if (k % 8 == 7) mid_second();
    end
    mid_second();
    set_time_cmd(sod_add(tr, -2));
    run_until(sod_add(tr, -2));
    for (int s = 0; s < 50; s++) begin
      run_seconds(1);
      mid_second();
      for (int k = 0; k < 2; k++) begin
        e = int'(rnd(NE));
        check_state(e, "random");
      end
      if (rnd(4) == 0) set_safe_feed(int'(rnd(40000)));
      if (rnd(3) == 0) begin
        random_entry(sod_add(obs_t, -5), on_w, off_w);
        put_entry(int'(rnd(NE)), on_w, off_w);
        n_rand_entries++;
      end
      if (rnd(8) == 0) begin
        n = int'(rnd(N_OUT));
        cfg_write(REG_OUT_MODE, 32'(m_mode) ^ (32'(1 + rnd(3)) << (2 * n)));
      end
      if (rnd(10) == 0) check_out_state();
    end
    cfg_write(REG_OUT_MODE, 32'h0);
    n_rand_edges = n_edges_checked - edges0;
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] d;
    u_clk.watchdog_limit = 1_000_000;  // 2.5 ms; the test needs about 0.8 ms
    rng_state = 32'h5C4E_D011 ^ (32'(seed) * 32'h0100_0193 + 32'h17);
    if (rng_state == 0) rng_state = 1;
    for (int n = 0; n < NE; n++) begin
      m_on[n] = '0;
      m_off[n] = '0;
      m_state[n] = '0;
    end
    for (int r = 0; r < N_SKIP; r++) cov_skip_dut[r] = 0;
    load_durations();
    power_on_reset();
    u_axil.max_valid_dly = 1;
    u_axil.max_ready_dly = 1;
    u_axil.early_ready_pct = 70;
    edge_rd = u_mon.n_edges;
    phase_invalid_time();
    phase_timed();
    phase_midnight();
    phase_fuzzy();
    phase_durations();
    phase_scan_writes();
    phase_race();
    phase_random();
    mid_second();
    settle_now();
    check_out_state();
    rd(REG_OVERRUN_CNT, d);
    check_eq(d, 32'd0, "OVERRUN_CNT with divisor 200 and light bus traffic");

    $display(
        "top_schedule: divisor %0d, seconds ticked %0d, time sets %0d, model scans %0d, polls %0d",
        DIV, n_seconds, n_time_sets, n_model_scans, n_polls);
    $display(
        "top_schedule: settle points %0d, o_feed_en edges checked %0d, STATE reads %0d, latches %0d",
        n_settles, n_edges_checked, n_state_checks, n_latches);
    $display("top_schedule: durations.txt formula checks %0d, DUT duration cases %0d", n_dur_file,
             n_dur_dut);
    $display("top_schedule: random phase: %0d entries written, %0d o_feed_en edges",
             n_rand_entries, n_rand_edges);
    $display("top_schedule: max edge lag after the second was seen %0d ns", max_edge_lag_ps / 1000);
    $display("cover: rollover_23:59:59_to_00:00:00=%0d", cov_rollover);
    $display("cover: entry_on_eq_off=%0d", cov_on_eq_off);
    for (int r = 0; r < N_SKIP; r++)
    $display("cover: skip_reason_%0d=%0d (SKIP_CNT increments)", r, cov_skip_dut[r]);
    $display(
        "cover: table_write_during_scan=%0d latch_clear_by_write=%0d mode_writes=%0d safe_invalid=%0d",
        cov_wr_in_scan, cov_latch_clear_wr, cov_modes, cov_safe_invalid);
    if (cov_rollover == 0) fail("cover: no midnight rollover");
    if (cov_on_eq_off == 0) fail("cover: no on = off entry evaluated at its time");
    for (int r = 0; r < N_SKIP; r++)
    if (cov_skip_dut[r] == 0) fail($sformatf("cover: skip reason %0d not counted", r));
    if (cov_wr_in_scan == 0) fail("cover: no table write seen during a scan");
    $display("PASS top_schedule (seed %0d, %0d checks)", seed, n_checks);
    $finish;
  end
endmodule
