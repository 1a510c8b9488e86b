// Top-level test of the sensor fault path against a model of the sensing
// chapter written here: every cause on each input, cause bits, IRQ, W1C,
// SAFE_FEED in use through recoveries (also during an inference), other
// channels, a sample-domain reset. Latency: RAIL, LOOP, SPIKE in samples
// (target 8), STALE in core cycles against STALE_LIMIT and its changes.
`timescale 1ps / 1ps

module tb_top_faults;
  `include "tb_top_common.svh"

  localparam int CORE_PS = 2500;
  localparam int SETTLE_NS = 250;  // beat to registers, with margin
  localparam int T_BASE = 2770;  // 26.0 degC
  localparam int O_BASE = 2482;  // 6.0 ppm
  localparam int NOISE = 15;  // codes, well below SPIKE_TH
  localparam int STALE_DEFAULT = 4_000_000;
  localparam int STALE_PERIOD = 400;  // core cycles between samples, paced phases
  localparam int STALE_TEST = 5 * STALE_PERIOD;  // core cycles
  localparam int STALE_RST = 4000;  // core cycles, sample-domain reset phase
  localparam int STALE_MARGIN = 100;  // core cycles: stream, C1 and pipeline
  localparam int STALE_LOWER = 3 * STALE_PERIOD;  // nonzero limit lowered to this
  localparam int STALE_RAISE = 8 * STALE_PERIOD;  // nonzero limit raised to this
  localparam int LAT_TARGET = 8;
  localparam int LAT_NONE = 99;
  localparam int MODE_SETTLED = 0;
  localparam int MODE_PAIRED = 1;
  localparam int MODE_SOLO = 2;
  localparam int MAX_SEQ = 128;
`ifdef VERILATOR
  localparam int N_RANDOM_DEFAULT = 400;
`else
  localparam int N_RANDOM_DEFAULT = 120;  // Icarus is slower
`endif
  // Beat accepted on the stream to o_safe_active: C1 crossing (the clocks
  // chapter gives no figure: two sample cycles and the synchronizer, with
  // margin), the sensing pipeline bound of 8 core cycles, the register stage.
  localparam int PIPE_CYCLES = 32;
  // STALE comes STALE_LIMIT core cycles after the last sample reaches the
  // checks, or after the write that enables the check (the sensing chapter);
  // a new limit applies one core cycle after the write. Measured from the
  // last beat accepted on the stream, or from the write's response, to the
  // o_irq rise, the delay adds at most the path of a beat to a registered
  // top-level output (C1 crossing, the sensing pipeline's 8 core cycles, the
  // register stage: PIPE_CYCLES) or the limit's path from the register to
  // the checks plus that one cycle (shorter). Hence the bound PIPE_CYCLES.
  localparam int STALE_BOUND = PIPE_CYCLES;
  localparam int WIN_CYCLES = PIPE_CYCLES + 2 * INFER_CYCLES_MAX;
  localparam int RACE_FAULT_SAMPLES = (INFER_CYCLES_MAX + PIPE_CYCLES) / 8 + 16;

  // ---------------------------------------------------------------------------
  // Soft checks: a mismatch is reported and counted, the run goes on so that
  // every figure is printed; any failure ends the run without PASS.
  // ---------------------------------------------------------------------------
  // Counts: n_checks are checks of the design (a DUT output against the
  // model or a value the test wrote); n_cons_checks, a subset of them, compare
  // one DUT output with another; n_model_checks test the testbench's own
  // model and n_cover_checks the coverage of the run, neither is a design check.
  int n_fail = 0;
  int n_cons_checks = 0;
  int n_model_checks = 0;
  int n_cover_checks = 0;

  task automatic report_fail(input bit cond, input string msg);
    if (!cond) begin
      n_fail++;
      if (n_fail <= 40) $display("FAIL %s @%0t ps (seed %0d)", msg, $time, seed);
    end
  endtask

  task automatic soft_check(input bit cond, input string msg);
    n_checks++;
    report_fail(cond, msg);
  endtask

  // Consistency: one DUT output against another.
  task automatic soft_check_cons(input bit cond, input string msg);
    n_checks++;
    n_cons_checks++;
    report_fail(cond, {"consistency: ", msg});
  endtask

  // Self-check of the testbench's model.
  task automatic soft_check_model(input bit cond, input string msg);
    n_model_checks++;
    report_fail(cond, {"model: ", msg});
  endtask

  task automatic soft_check_cover(input bit cond, input string msg);
    n_cover_checks++;
    report_fail(cond, {"cover: ", msg});
  endtask

  int unsigned tb_rng = 32'h1357_9BDF;

  function automatic int unsigned trnd(input int unsigned range);
    tb_rng = tb_rng ^ (tb_rng << 13);
    tb_rng = tb_rng ^ (tb_rng >> 17);
    tb_rng = tb_rng ^ (tb_rng << 5);
    if (range == 0) return 0;
    return tb_rng % range;
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the sensing chapter's checks and fault state (per input), of the
  // sticky cause bits, of IRQ_STATUS bits T_FAULT, O_FAULT, SAFE_FEED and of
  // OTHER_CNT. Configuration mirrors what the test writes.
  // ---------------------------------------------------------------------------
  int m_chan[2];
  int m_rail_lo[2];
  int m_rail_hi[2];
  int m_loop_min[2];
  int m_spike_th[2];
  int m_recover[2];
  bit m_seen[2];
  int m_hist1[2];  // x[n-1]
  int m_hist2[2];  // x[n-2]
  bit m_faulted[2];
  int m_clean[2];
  logic [3:0] m_cause[2];
  logic [7:0] m_irq_st;  // bits 1..3 modelled
  bit m_safe;  // an input is faulted: SAFE_FEED required
  bit m_win = 0;  // both healthy, recovery window open
  bit m_win_fell = 0;  // o_safe_active fell in this window
  longint unsigned m_win_start = 0;  // ps, acceptance of the recovering beat
  longint unsigned m_win_end = 0;  // ps
  longint unsigned m_fault_time = 0;  // ps, acceptance of the last flagged beat
  bit stale_possible = 0;  // the design may flag STALE before the model does
  int n_win = 0;
  int n_win_fell = 0;
  int clr_min = 1 << 30;  // core cycles, recovering beat to o_safe_active low
  int clr_max = 0;
  int n_either = 0;  // register checks inside a recovery window
  int n_either_safe = 0;  // of which SAFE_FEED was still in use
  int m_other;
  logic [3:0] m_last_causes[2];
  int cov_cause[8];  // cause flagged, per input and cause
  int n_model_samples = 0;
  int n_recoveries = 0;
  int safe_val;
  logic [7:0] irq_en = 8'h00;
  longint unsigned last_acc_time[2];
  logic [31:0] last_cause_w;

  function automatic string cause_name(input int cause);
    case (cause)
      CAUSE_RAIL: return "rail";
      CAUSE_LOOP: return "loop";
      CAUSE_SPIKE: return "spike";
      default: return "stale";
    endcase
  endfunction

  function automatic string inp_name(input int inp);
    return (inp == 0) ? "temp" : "oxygen";
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < 2; i++) begin
      m_chan[i] = i;
      m_rail_lo[i] = 16;
      m_rail_hi[i] = 4079;
      m_loop_min[i] = (i == 0) ? 0 : 620;
      m_spike_th[i] = 200;
      m_recover[i] = 16;
      m_seen[i] = 0;
      m_hist1[i] = 0;
      m_hist2[i] = 0;
      m_faulted[i] = 1;  // faulted after reset, no cause bit
      m_clean[i] = 0;
      m_cause[i] = 4'b0;
      m_last_causes[i] = 4'b0;
      last_acc_time[i] = 0;
    end
    for (int j = 0; j < 8; j++) cov_cause[j] = 0;
    m_irq_st = 8'h00;
    m_safe   = 1;
    m_win    = 0;
    m_other  = 0;
  endfunction

  // SAFE_FEED in use (fuzzy chapter, feed percentage in use): required while
  // an input is faulted. Once both are healthy it stays in use until an
  // inference that started with both healthy has completed (the default sets
  // have shoulders at both range ends, so every inference fires). The start
  // instant is not visible here: the recovering sample's update starts that
  // inference at once, or after the run in progress (at most one inference
  // latency), so SAFE_FEED is accepted for PIPE_CYCLES plus two inference
  // latencies after the recovering beat and forbidden after that.
  function automatic void model_safe();
    bit now_safe;
    now_safe = m_faulted[0] || m_faulted[1];
    if (now_safe) begin
      m_win = 0;
    end else if (m_safe) begin
      m_win = 1;
      m_win_fell = 0;
      m_win_start = $time;
      m_win_end = $time + longint'(WIN_CYCLES) * CORE_PS;
      n_win++;
    end
    m_safe = now_safe;
  endfunction

  // SAFE_FEED is allowed but not required.
  function automatic bit model_safe_either();
    return !m_safe && m_win && $time <= m_win_end;
  endfunction

  function automatic void model_flag(input int inp, input logic [3:0] causes);
    m_faulted[inp] = 1;
    m_clean[inp] = 0;
    m_fault_time = $time;
    m_cause[inp] = m_cause[inp] | causes;
    m_irq_st[IRQ_T_FAULT+inp] = 1'b1;
    for (int c = 0; c < 4; c++) begin
      if (causes[c]) cov_cause[inp*4+c]++;
    end
  endfunction

  function automatic logic [3:0] model_sample(input int inp, input int code);
    int p1, p2, th;
    logic [3:0] causes;
    if (m_seen[inp]) begin
      p1 = m_hist1[inp];
      p2 = m_hist2[inp];
    end else begin
      p1 = code;  // the first sample fills the whole history
      p2 = code;
    end
    th = m_spike_th[inp];
    causes = 4'b0;
    if (code <= m_rail_lo[inp] || code >= m_rail_hi[inp]) causes[CAUSE_RAIL] = 1'b1;
    if (code < m_loop_min[inp]) causes[CAUSE_LOOP] = 1'b1;
    if ((p1 - p2 > th && p1 - code > th) || (p2 - p1 > th && code - p1 > th))
      causes[CAUSE_SPIKE] = 1'b1;
    m_seen[inp]  = 1;
    m_hist2[inp] = p1;
    m_hist1[inp] = code;
    if (causes != 4'b0) begin
      model_flag(inp, causes);
    end else begin
      if (m_clean[inp] < 255) m_clean[inp]++;
      if (m_faulted[inp] && m_clean[inp] >= ((m_recover[inp] == 0) ? 1 : m_recover[inp])) begin
        m_faulted[inp] = 0;
        n_recoveries++;
      end
    end
    model_safe();
    n_model_samples++;
    return causes;
  endfunction

  function automatic void model_stale(input int inp);
    model_flag(inp, 4'b1 << CAUSE_STALE);
    model_safe();
  endfunction

  function automatic void model_beat(input int chan, input logic [15:0] tdata);
    int code;
    bit mapped;
    code   = (tdata[15:12] != 4'd0) ? 4095 : int'(tdata[11:0]);
    mapped = 0;
    for (int i = 0; i < 2; i++) begin
      if (m_chan[i] == chan) begin
        m_last_causes[i] = model_sample(i, code);
        last_acc_time[i] = u_axis.last_accept_time;
        mapped = 1;
      end
    end
    if (!mapped) m_other++;
  endfunction

  // ---------------------------------------------------------------------------
  // SAFE_ACTIVE monitor, every core cycle on o_safe_active: required while an
  // input has been faulted for PIPE_CYCLES, forbidden once the recovery
  // window has ended with both inputs healthy. Its rising edge sets the
  // SAFE_FEED IRQ bit (the value itself is checked against the model); a rise
  // needs a fault. STALE is flagged by the design before the model, so the
  // stale phases leave out the forbidden and the rise checks.
  // ---------------------------------------------------------------------------
  bit mon_safe_en = 0;
  logic safe_q = 1'b1;
  longint unsigned n_cyc_checks = 0;
  int n_safe_rises = 0;
  bit mon_bad_fault = 0;
  bit mon_bad_win = 0;

  task automatic mon_fail(input string msg);
    n_fail++;
    if (n_fail <= 40) $display("FAIL %s @%0t ps (seed %0d)", msg, $time, seed);
  endtask

  always @(posedge clk) begin
    bit faulted_now, fault_old, win_over;
    int cycles;
    if (mon_safe_en && rst_n === 1'b1) begin
      faulted_now = m_faulted[0] || m_faulted[1];
      fault_old = faulted_now && ($time > m_fault_time + longint'(PIPE_CYCLES) * CORE_PS);
      win_over = !faulted_now && !stale_possible && (!m_win || $time > m_win_end) &&
          ($time > m_fault_time + longint'(PIPE_CYCLES) * CORE_PS);
      if (safe_active_out === 1'b1 && safe_q === 1'b0) begin
        m_irq_st[IRQ_SAFE_FEED] = 1'b1;
        n_safe_rises++;
        if (!faulted_now && !stale_possible &&
            $time > m_fault_time + longint'(PIPE_CYCLES) * CORE_PS)
          mon_fail("o_safe_active rose with both inputs healthy");
      end
      if (safe_active_out === 1'b0 && safe_q === 1'b1 && m_win && !m_win_fell && !faulted_now) begin
        m_win_fell = 1;
        n_win_fell++;
        cycles = int'(($time - m_win_start) / CORE_PS);
        if (cycles < clr_min) clr_min = cycles;
        if (cycles > clr_max) clr_max = cycles;
      end
      n_cyc_checks++;
      // One failure per episode, not one per cycle.
      if (fault_old && safe_active_out !== 1'b1 && !mon_bad_fault)
        mon_fail($sformatf("o_safe_active %b with an input faulted", safe_active_out));
      mon_bad_fault = fault_old && safe_active_out !== 1'b1;
      if (win_over && safe_active_out !== 1'b0 && !mon_bad_win)
        mon_fail($sformatf(
                 "o_safe_active %b %0d cycles after both inputs recovered (window %0d)",
                 safe_active_out,
                 ($time - m_win_start) / CORE_PS,
                 WIN_CYCLES
                 ));
      mon_bad_win = win_over && safe_active_out !== 1'b0;
    end
    safe_q <= safe_active_out;
  end

  // ---------------------------------------------------------------------------
  // Stimulus and register helpers
  // ---------------------------------------------------------------------------
  function automatic int base_code(input int inp);
    return (inp == 0) ? T_BASE : O_BASE;
  endfunction

  function automatic int clean_code(input int inp);
    return base_code(inp) + int'(trnd(2 * NOISE + 1)) - NOISE;
  endfunction

  task automatic send_beat(input int chan, input logic [15:0] tdata);
    bit acc;
    u_axis.send(3'(chan), tdata, acc);
    soft_check(acc, $sformatf("beat chan %0d data 0x%04h not accepted", chan, tdata));
    if (acc) model_beat(chan, tdata);
  endtask

  // Compare every register the fault path drives with the model.
  task automatic check_state(input string tag);
    logic [31:0] cause_w, st, irq_w, fp, res, oc;
    logic [31:0] cause_exp;
    bit either, out_safe;
    rd(REG_SENSE_CAUSE, cause_w);
    last_cause_w = cause_w;
    cause_exp = {20'd0, m_cause[1], 4'd0, m_cause[0]};
    soft_check(cause_w === cause_exp, $sformatf(
               "%s: SENSE_CAUSE 0x%08h, model 0x%08h", tag, cause_w, cause_exp));
    rd(REG_STATUS, st);
    soft_check(st[ST_T_HEALTHY] === !m_faulted[0] && st[ST_O_HEALTHY] === !m_faulted[1], $sformatf(
               "%s: STATUS healthy T %b O %b, model T %b O %b",
               tag,
               st[ST_T_HEALTHY],
               st[ST_O_HEALTHY],
               !m_faulted[0],
               !m_faulted[1]
               ));
    either = model_safe_either();
    if (!either)
      soft_check(st[ST_SAFE_ACTIVE] === m_safe, $sformatf(
                 "%s: STATUS.SAFE_ACTIVE %b, model %b", tag, st[ST_SAFE_ACTIVE], m_safe));
    rd(REG_IRQ_STATUS, irq_w);
    soft_check(irq_w[3:1] === m_irq_st[3:1], $sformatf(
               "%s: IRQ_STATUS[3:1] (SAFE_FEED, O_FAULT, T_FAULT) %b, model %b",
               tag,
               irq_w[3:1],
               m_irq_st[3:1]
               ));
    soft_check_cons(
        irq === |(irq_w[7:0] & irq_en), $sformatf(
        "%s: o_irq %b with IRQ_STATUS 0x%02h IRQ_ENABLE 0x%02h", tag, irq, irq_w[7:0], irq_en));
    rd(REG_FP_IN_USE, fp);
    out_safe = safe_active_out;
    rd(REG_FZ_RESULT, res);
    if (!fp[16] && fp[15:0] !== res[15:0] || fp[16] !== out_safe) begin
      // An inference completed, or SAFE_FEED went out of use in the recovery
      // window, between the two reads: read both again.
      wait_ns(1200);
      either = model_safe_either();
      rd(REG_FP_IN_USE, fp);
      out_safe = safe_active_out;
      rd(REG_FZ_RESULT, res);
    end
    if (either) begin
      // Recovery window: either value, consistent with each other.
      n_either++;
      soft_check_cons(
          fp[16] === out_safe, $sformatf(
          "%s: recovery window: FP_IN_USE.safe_active %b, o_safe_active %b", tag, fp[16], out_safe
          ));
      if (fp[16] === 1'b1) n_either_safe++;
    end else begin
      soft_check(fp[16] === m_safe && out_safe === m_safe, $sformatf(
                 "%s: FP_IN_USE.safe_active %b o_safe_active %b, model %b%s",
                 tag,
                 fp[16],
                 out_safe,
                 m_safe,
                 m_win ? $sformatf(
                     " (%0d cycles after the recovering beat, window %0d)",
                     ($time - m_win_start) / CORE_PS,
                     WIN_CYCLES
                 ) : ""
                 ));
    end
    if (fp[16] === 1'b1)
      soft_check(fp[15:0] === 16'(safe_val), $sformatf(
                 "%s: SAFE_FEED in use but FP_IN_USE 0x%04h, SAFE_FEED %0d", tag, fp[15:0], safe_val
                 ));
    else
      soft_check_cons(res[17:16] === 2'b11 && fp[15:0] === res[15:0], $sformatf(
                      "%s: FZ_RESULT in use: FP_IN_USE 0x%05h, FZ_RESULT 0x%05h (expected valid, fired, equal)",
                      tag,
                      fp,
                      res
                      ));
    rd(REG_OTHER_CNT, oc);
    soft_check(oc === 32'(m_other), $sformatf("%s: OTHER_CNT %0d, model %0d", tag, oc, m_other));
  endtask

  task automatic send_settled(input int chan, input logic [15:0] tdata, input string tag);
    send_beat(chan, tdata);
    wait_ns(SETTLE_NS);
    check_state($sformatf("%s (chan %0d data 0x%04h)", tag, chan, tdata));
  endtask

  task automatic set_irq_en(input logic [7:0] value);
    wr(REG_IRQ_ENABLE, {24'd0, value});
    irq_en = value;
  endtask

  task automatic w1c_irq(input logic [31:0] bits, input logic [3:0] strb);
    wr_strb(REG_IRQ_STATUS, bits, strb);
    if (strb[0]) m_irq_st = m_irq_st & ~bits[7:0];
  endtask

  task automatic w1c_cause(input logic [31:0] bits, input logic [3:0] strb);
    wr_strb(REG_SENSE_CAUSE, bits, strb);
    if (strb[0]) m_cause[0] = m_cause[0] & ~bits[3:0];
    if (strb[1]) m_cause[1] = m_cause[1] & ~bits[11:8];
  endtask

  task automatic clear_all();
    w1c_cause(32'h0000_0F0F, 4'hF);
    w1c_irq(32'h0000_00FF, 4'hF);
  endtask

  task automatic set_recover(input int inp, input int value);
    wr(sense_addr(inp, SENSE_FILTER), {16'd0, 8'(value), 5'd0, 3'd1});
    m_recover[inp] = value;
  endtask

  task automatic set_loop(input int inp, input int value);
    wr(sense_addr(inp, SENSE_LOOP), 32'(value));
    m_loop_min[inp] = value;
  endtask

  task automatic set_spike(input int inp, input int value);
    wr(sense_addr(inp, SENSE_SPIKE), 32'(value));
    m_spike_th[inp] = value;
  endtask

  task automatic set_stale(input int inp, input int value);
    wr(sense_addr(inp, SENSE_STALE), 32'(value));
  endtask

  // ---------------------------------------------------------------------------
  // IRQ edge monitor: time of the first o_irq rise after arming and the beat
  // counts of two channels at that moment. o_irq rises in the cycle the cause
  // bit is set (both registered from the same event).
  // ---------------------------------------------------------------------------
  bit mon_armed = 0;
  bit mon_rose = 0;
  longint unsigned mon_time = 0;
  longint unsigned mon_cnt_watch = 0;
  longint unsigned mon_cnt_other = 0;
  int mon_chan_watch = 0;
  int mon_chan_other = 1;

  always @(posedge clk) begin
    if (mon_armed && !mon_rose && irq === 1'b1) begin
      mon_rose = 1;
      mon_time = $time;
      mon_cnt_watch = u_axis.n_sent_chan[mon_chan_watch];
      mon_cnt_other = u_axis.n_sent_chan[mon_chan_other];
    end
  end

  task automatic arm_monitor(input int chan_watch, input int chan_other);
    mon_chan_watch = chan_watch;
    mon_chan_other = chan_other;
    mon_rose = 0;
    mon_armed = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Latency table: [mode][input][cause], LAT_NONE = not flagged, -1 = not run.
  // ---------------------------------------------------------------------------
  int lat_tab[3][2][4];
  int n_lat_runs = 0;
  int n_resync = 0;  // model resynchronized after a reported mismatch

  function automatic void lat_record(input int mode, input int inp, input int cause, input int lat);
    if (lat_tab[mode][inp][cause] < lat) lat_tab[mode][inp][cause] = lat;
    n_lat_runs++;
  endfunction

  // Beat sequence for the directed phases.
  int seq_chan[MAX_SEQ];
  logic [15:0] seq_data[MAX_SEQ];
  bit seq_target[MAX_SEQ];  // beat of the target input
  int seq_n = 0;
  int seq_onset = 0;  // index of the first fault beat

  function automatic void seq_add(input int chan, input logic [15:0] data, input bit target);
    seq_chan[seq_n]   = chan;
    seq_data[seq_n]   = data;
    seq_target[seq_n] = target;
    seq_n++;
  endfunction

  // Target sample followed (paired) by a clean sample of the other input.
  function automatic void seq_add_target(input int inp, input logic [15:0] data, input bit paired);
    seq_add(m_chan[inp], data, 1'b1);
    if (paired) seq_add(m_chan[1-inp], 16'(clean_code(1 - inp)), 1'b0);
  endfunction

  // ---------------------------------------------------------------------------
  // Settled fault: each beat is followed by a full register check, so the
  // cause bit is seen at the exact sample that flags it. Returns the number
  // of target samples from the onset (counted as 1) to the bit reading set.
  // ---------------------------------------------------------------------------
  task automatic run_settled(input int inp, input int cause, input string tag, output int lat);
    lat = LAT_NONE;
    for (int k = 0; k < seq_n; k++) begin
      send_settled(seq_chan[k], seq_data[k], tag);
      if (k >= seq_onset && lat == LAT_NONE && cause >= 0 && last_cause_w[8*inp+cause]) begin
        lat = 0;
        for (int j = seq_onset; j <= k; j++) begin
          if (seq_target[j]) lat++;
        end
      end
    end
    if (cause >= 0) begin
      soft_check(lat != LAT_NONE, $sformatf(
                 "%s: %s cause of %s never set", tag, cause_name(cause), inp_name(inp)));
      lat_record(MODE_SETTLED, inp, cause, lat);
    end
  endtask

  // Fault pattern of one cause on one input: n_pre clean samples, the fault,
  // n_post clean samples (enough to recover).
  function automatic void build_fault(input int inp, input int cause, input int variant,
                                      input bit paired, input int n_pre, input int n_post,
                                      input bit exact);
    int base, spike_amp;
    base  = base_code(inp);
    seq_n = 0;
    for (int k = 0; k < n_pre; k++) begin
      seq_add_target(inp, 16'(exact ? base : clean_code(inp)), paired);
    end
    seq_onset = seq_n;
    case (cause)
      CAUSE_RAIL: begin
        for (int k = 0; k < 3; k++) begin
          case (variant)
            0: seq_add_target(inp, 16'(m_rail_lo[inp] - int'(trnd(2)) * k), paired);
            1: seq_add_target(inp, 16'(m_rail_hi[inp] + int'(trnd(2)) * k), paired);
            default: seq_add_target(inp, 16'h1000 << trnd(4) | 16'(base), paired);
          endcase
        end
      end
      CAUSE_LOOP: begin
        for (int k = 0; k < 3; k++) seq_add_target(inp, 16'(m_loop_min[inp] - 1 - k * 50), paired);
      end
      default: begin  // single-sample spike, up or down
        // With noisy neighbours the step must clear the threshold by the
        // noise on both sides.
        spike_amp = m_spike_th[inp] + 1 + (exact ? 0 : 2 * NOISE + int'(trnd(100)));
        if (variant == 0) seq_add_target(inp, 16'(base + spike_amp), paired);
        else seq_add_target(inp, 16'(base - spike_amp), paired);
      end
    endcase
    for (int k = 0; k < n_post; k++) begin
      seq_add_target(inp, 16'(exact ? base : clean_code(inp)), paired);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Streamed fault at full rate: the IRQ edge gives the number of samples of
  // the input accepted on the stream from the onset (counted as 1) up to the
  // cycle the cause bit is set.
  // ---------------------------------------------------------------------------
  task automatic run_stream(input int inp, input int cause, input bit solo, output int lat);
    longint unsigned onset_cnt;
    string tag;
    tag = $sformatf("stream %s %s %s", solo ? "solo" : "paired", inp_name(inp), cause_name(cause));
    clear_all();
    set_irq_en(8'(1 << (IRQ_T_FAULT + inp)));
    check_state({tag, ": before"});
    soft_check(irq === 1'b0, {tag, ": o_irq high before the fault"});
    build_fault(inp, cause, (cause == CAUSE_RAIL) ? 1 : int'(trnd(2)), !solo, 4, m_recover[inp] + 4,
                1'b0);
    u_axis.min_gap = 0;
    u_axis.max_gap = 0;
    onset_cnt = 0;
    arm_monitor(m_chan[inp], m_chan[1-inp]);
    for (int k = 0; k < seq_n; k++) begin
      if (k == seq_onset) onset_cnt = u_axis.n_sent_chan[m_chan[inp]];
      send_beat(seq_chan[k], seq_data[k]);
    end
    wait_ns(500);
    mon_armed = 0;
    if (mon_rose) lat = int'(mon_cnt_watch - onset_cnt);
    else lat = LAT_NONE;
    soft_check(mon_rose, {tag, ": o_irq never rose"});
    soft_check_model(m_last_causes[inp] == 4'b0 && !m_faulted[inp], {tag, ": not recovered"});
    check_state({tag, ": after"});
    lat_record(solo ? MODE_SOLO : MODE_PAIRED, inp, cause, lat);
  endtask

  // ---------------------------------------------------------------------------
  // Paced streaming (one beat of each enabled input per STALE_PERIOD cycles).
  // ---------------------------------------------------------------------------
  task automatic paced(input bit send_t, input bit send_o, input int n_periods);
    longint unsigned t_end;
    for (int p = 0; p < n_periods; p++) begin
      t_end = $time + longint'(STALE_PERIOD) * CORE_PS;
      if (send_t) send_beat(m_chan[0], 16'(clean_code(0)));
      if (send_o) send_beat(m_chan[1], 16'(clean_code(1)));
      while ($time < t_end) @(posedge clk);
    end
  endtask

  // STALE figures: worst latency of the basic case (limit STALE_TEST, from
  // the last accepted beat), worst excess over the nominal instant of every
  // STALE case.
  int stale_lat_max = -1;
  int stale_excess_max = -1;
  int n_stale_cases = 0;

  // One STALE case: o_irq (the input's fault bit alone enabled, the bit clear)
  // must rise no earlier than t_early and no later than t_nominal plus
  // STALE_BOUND (ps). t_nominal is the instant the specification gives,
  // counted from the latest possible start (a sample's acceptance, or a
  // write's response); the excess over it is the STALE figure. The model
  // takes the design's STALE when it was flagged.
  task automatic stale_expect(input int inp, input string tag, input longint unsigned t_early,
                              input longint unsigned t_nominal, input int limit);
    int excess;
    excess = mon_rose ? int'((longint'(mon_time) - longint'(t_nominal)) / CORE_PS) : 1 << 30;
    soft_check(
        mon_rose && mon_time >= t_early && mon_time <= t_nominal + longint'(STALE_BOUND) * CORE_PS,
        $sformatf(
        "%s: STALE %0d cycles after the nominal instant, expected %0d..%0d (limit %0d)",
        tag,
        excess,
        int'((longint'(t_early) - longint'(t_nominal)) / CORE_PS),
        STALE_BOUND,
        limit
        ));
    $display("%s: STALE_LIMIT %0d: flagged %0d cycles after the nominal instant", tag, limit,
             excess);
    n_stale_cases++;
    if (excess > stale_excess_max) stale_excess_max = excess;
    if (mon_rose) model_stale(inp);
    check_state({tag, ": flagged"});
  endtask

  // RECOVER + 1 clean samples of both inputs, each checked.
  task automatic stale_recover(input int inp, input string tag);
    for (int k = 0; k < m_recover[inp] + 1; k++) begin
      send_settled(m_chan[inp], 16'(clean_code(inp)), {tag, ": recovery"});
      send_settled(m_chan[1-inp], 16'(clean_code(1 - inp)), {tag, ": recovery, other input"});
    end
    soft_check_model(!m_faulted[inp], {tag, ": did not recover"});
  endtask

  // Paced periods of the other input until $time reaches t_end.
  task automatic paced_until(input int other, input longint unsigned t_end);
    while ($time < t_end) paced(other == 0, other == 1, 1);
  endtask

  // Stale on one input while the other keeps streaming.
  task automatic run_stale(input int inp);
    int other, lat_cycles, lat_samples;
    longint unsigned t_last, cnt0, t_issue, t_wr;
    string tag;
    other = 1 - inp;
    tag = $sformatf("stale %s", inp_name(inp));
    stale_possible = 1;
    clear_all();
    set_irq_en(8'(1 << (IRQ_T_FAULT + inp)));
    // Limit of five sample periods, written from the default limit once a
    // sample has reached the checks; both inputs streamed, then one stops.
    send_beat(m_chan[inp], 16'(clean_code(inp)));
    wait_ns(SETTLE_NS);
    set_stale(inp, STALE_TEST);
    paced(1'b1, 1'b1, 6);
    check_state({tag, ": streaming under the limit"});
    paced(inp == 0, inp == 1, 1);
    t_last = last_acc_time[inp];
    cnt0   = u_axis.n_sent_chan[m_chan[other]];
    arm_monitor(m_chan[other], m_chan[inp]);
    paced(other == 0, other == 1, 2 * STALE_TEST / STALE_PERIOD + 2);
    mon_armed = 0;
    if (mon_rose) begin
      lat_cycles  = int'((mon_time - t_last) / CORE_PS);
      lat_samples = int'(mon_cnt_watch - cnt0);
    end else begin
      lat_cycles  = -1;
      lat_samples = LAT_NONE;
    end
    $display(
        "%s: STALE_LIMIT %0d cycles (%0d sample periods): flagged %0d cycles after the last sample (%0d samples of the other input)",
        tag, STALE_TEST, STALE_TEST / STALE_PERIOD, lat_cycles, lat_samples);
    // Not before the limit, not later than the limit plus STALE_BOUND.
    soft_check(mon_rose && lat_cycles >= STALE_TEST && lat_cycles <= STALE_TEST + STALE_BOUND,
               $sformatf(
               "%s: flagged %0d cycles after the last sample, limit %0d (+%0d)",
               tag,
               lat_cycles,
               STALE_TEST,
               STALE_BOUND
               ));
    if (lat_cycles > stale_lat_max) stale_lat_max = lat_cycles;
    if (!mon_rose) stale_lat_max = 1 << 30;
    if (!mon_rose) stale_excess_max = 1 << 30;
    else if (lat_cycles - STALE_TEST > stale_excess_max) stale_excess_max = lat_cycles - STALE_TEST;
    n_stale_cases++;
    model_stale(inp);
    check_state({tag, ": flagged"});
    // Flagged once: cleared, two more limits of silence, no new cause or IRQ.
    w1c_cause(32'(1 << (8 * inp + CAUSE_STALE)), 4'hF);
    w1c_irq(32'(1 << (IRQ_T_FAULT + inp)), 4'hF);
    check_state({tag, ": cleared"});
    paced(other == 0, other == 1, 2 * STALE_TEST / STALE_PERIOD);
    check_state({tag, ": flagged once"});
    // The next samples count toward recovery.
    for (int k = 0; k < m_recover[inp] + 1; k++) begin
      send_settled(m_chan[inp], 16'(clean_code(inp)), {tag, ": recovery"});
      send_settled(m_chan[other], 16'(clean_code(other)), {tag, ": recovery, other input"});
    end
    soft_check_model(!m_faulted[inp], {tag, ": did not recover"});
    // STALE_LIMIT = 0 disables the check: three limits of silence, no cause.
    set_stale(inp, 0);
    paced(other == 0, other == 1, 3 * STALE_TEST / STALE_PERIOD);
    check_state({tag, ": STALE_LIMIT 0, silent input"});
    // Enabling the check again (0 to a nonzero limit) just after a sample:
    // the input has been silent for far less than the new limit, so no
    // STALE may be flagged.
    send_beat(m_chan[inp], 16'(clean_code(inp)));
    wait_ns(SETTLE_NS);
    set_stale(inp, STALE_DEFAULT);
    wait_ns(SETTLE_NS);
    check_state({tag, ": STALE_LIMIT 0 to nonzero, 100 cycles after a sample"});
    if (last_cause_w[8*inp+CAUSE_STALE] === 1'b1 && !m_cause[inp][CAUSE_STALE]) begin
      // Reported above; the model takes the design's STALE so that the checks
      // after this one are not failures of the same cause.
      n_resync++;
      model_stale(inp);
      stale_recover(inp, {tag, ": after resync"});
    end

    // Enabling after a silence longer than the new limit: the write counts
    // as a sample, so STALE comes STALE_TEST cycles after the write, not at
    // once (the silence already exceeds the limit when counted from the last
    // sample). Bounds: not before the write was issued plus the limit, not
    // after its response plus the limit plus STALE_BOUND.
    set_stale(inp, 0);
    paced(other == 0, other == 1, 3 * STALE_TEST / STALE_PERIOD);
    clear_all();
    check_state({tag, ": STALE_LIMIT 0, silent for three limits"});
    arm_monitor(m_chan[other], m_chan[inp]);
    t_last  = last_acc_time[inp];
    t_issue = $time;
    set_stale(inp, STALE_TEST);
    t_wr = $time;
    paced_until(other, t_wr + longint'(STALE_TEST + STALE_BOUND + STALE_PERIOD) * CORE_PS);
    mon_armed = 0;
    $display("%s: enabled %0d cycles after the last sample", tag,
             int'((t_issue - t_last) / CORE_PS));
    stale_expect(inp, {tag, ": enabled after a silence longer than the limit"},
                 t_issue + longint'(STALE_TEST) * CORE_PS, t_wr + longint'(STALE_TEST) * CORE_PS,
                 STALE_TEST);
    stale_recover(inp, {tag, ": enabled after a silence"});

    // Nonzero to a larger nonzero limit half-way through a silence: the count
    // goes on from the last sample, so STALE comes STALE_RAISE cycles after
    // that sample (not after the old limit, not STALE_RAISE after the write).
    clear_all();
    paced(inp == 0, inp == 1, 1);
    t_last = last_acc_time[inp];
    arm_monitor(m_chan[other], m_chan[inp]);
    paced_until(other, t_last + longint'(STALE_TEST / 2) * CORE_PS);
    set_stale(inp, STALE_RAISE);
    paced_until(other, t_last + longint'(STALE_RAISE + STALE_BOUND + STALE_PERIOD) * CORE_PS);
    mon_armed = 0;
    stale_expect(inp, {tag, ": limit raised during a silence"},
                 t_last + longint'(STALE_RAISE) * CORE_PS, t_last + longint'(STALE_RAISE) * CORE_PS,
                 STALE_RAISE);
    stale_recover(inp, {tag, ": limit raised"});

    // Nonzero to a smaller nonzero limit once the silence exceeds the new
    // limit but not the old one: the count goes on from the last sample, so
    // STALE comes as soon as the new limit applies (one cycle after the
    // write), not before the write and not STALE_LOWER after it.
    clear_all();
    paced(inp == 0, inp == 1, 1);
    t_last = last_acc_time[inp];
    arm_monitor(m_chan[other], m_chan[inp]);
    paced_until(other, t_last + longint'((STALE_LOWER + STALE_RAISE) / 2) * CORE_PS);
    t_issue = $time;
    set_stale(inp, STALE_LOWER);
    t_wr = $time;
    paced_until(other, t_wr + longint'(STALE_BOUND + STALE_PERIOD) * CORE_PS);
    mon_armed = 0;
    $display("%s: limit lowered %0d cycles after the last sample", tag,
             int'((t_issue - t_last) / CORE_PS));
    stale_expect(inp, {tag, ": limit lowered below the silence"}, t_issue, t_wr, STALE_LOWER);
    stale_recover(inp, {tag, ": limit lowered"});
    set_stale(inp, STALE_DEFAULT);
    stale_possible = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Recovery and the inference that may use it. Observation points are
  // feed_fuzzy's unit ports of the fuzzy chapter (the healthy bits it
  // receives, o_busy, o_infer_done). They are timing markers only: they place
  // the recovery and the engine's runs in time and never give an expected
  // value. The engine returns to idle after every run, so each run starts on
  // a rise of o_busy and samples the healthy bits of the cycle before.
  // ---------------------------------------------------------------------------
  logic [2*17-1:0] pr_sense;  // {oxygen value, healthy, temperature value, healthy}
  logic pr_busy;
  logic pr_done;
  assign pr_sense = u_dut.u_fuzzy.i_sense;
  assign pr_busy  = u_dut.u_fuzzy.o_busy;
  assign pr_done  = u_dut.u_fuzzy.o_infer_done;

  localparam int RACE_IDLE = 0;  // waiting for both healthy bits at the engine
  localparam int RACE_WAIT = 1;  // waiting for a run started with both healthy
  localparam int RACE_RUN = 2;  // that run in progress
  localparam int RACE_CLEAR = 3;  // its result out: waiting for o_safe_active to fall
  localparam int RACE_END = 4;
  // o_infer_done to o_safe_active: the result register and feed_regs'
  // registered SAFE_ACTIVE, with margin.
  localparam int RACE_REG_CYCLES = 4;

  bit race_armed = 0;
  int race_phase = RACE_IDLE;
  bit race_busy = 0;  // the engine was running when the recovery arrived
  bit race_hold_ok = 1;
  logic race_h_q = 1'b0;  // both healthy at the engine, previous edge
  logic race_busy_q = 1'b0;  // o_busy, previous edge
  bit race_first_done = 0;  // first o_infer_done after the recovery seen
  longint unsigned race_arr_time = 0;
  longint unsigned race_done_time = 0;  // first o_infer_done after the recovery
  longint unsigned race_start_time = 0;  // start of the first run with both healthy
  longint unsigned race_qual_time = 0;  // its o_infer_done
  longint unsigned race_clear_time = 0;
  int n_race = 0;
  int n_race_hit = 0;  // recoveries that completed during an inference
  int n_race_idle = 0;  // recoveries that found the engine idle
  int n_race_read = 0;  // register reads of SAFE_FEED right after recovery
  int race_arr_min = 1 << 30;  // core cycles, recovering beat to o_safe_active low
  int race_arr_max = 0;

  // From the recovery at the engine up to and including the cycle of the
  // o_infer_done of the first run that started after it (both healthy bits
  // sampled at its start), SAFE_FEED must be in use: every earlier result
  // came from a run started on a faulted input. This holds whether the
  // engine was busy (the run in progress, then the pending start) or idle
  // (the recovering sample's update starts the run) at the recovery.
  always @(posedge clk) begin
    bit healthy_both, started;
    healthy_both = pr_sense[0] === 1'b1 && pr_sense[17] === 1'b1;
    started = pr_busy === 1'b1 && race_busy_q !== 1'b1;
    if (race_armed) begin
      if (race_phase == RACE_WAIT || race_phase == RACE_RUN) begin
        if (safe_active_out !== 1'b1) begin
          if (race_hold_ok) race_clear_time = $time;
          race_hold_ok = 0;
        end
        if (pr_done === 1'b1 && !race_first_done) begin
          race_first_done = 1;
          race_done_time  = $time;
        end
      end
      case (race_phase)
        RACE_IDLE: begin
          if (healthy_both && race_h_q !== 1'b1) begin
            race_arr_time = $time;
            race_busy = pr_busy === 1'b1;
            race_first_done = 0;
            race_phase = RACE_WAIT;
          end
        end
        RACE_WAIT: begin
          // A run that started at the previous edge sampled race_h_q.
          if (started && race_h_q === 1'b1) begin
            race_start_time = $time;
            race_phase = RACE_RUN;
          end
        end
        RACE_RUN: begin
          if (pr_done === 1'b1) begin
            race_qual_time = $time;
            race_phase = RACE_CLEAR;
          end
        end
        RACE_CLEAR: begin
          if (safe_active_out === 1'b0) begin
            if (race_hold_ok) race_clear_time = $time;
            race_phase = RACE_END;
          end
        end
        default: begin
        end
      endcase
    end
    race_h_q <= healthy_both;
    race_busy_q <= pr_busy;
  end

  // A fault of RACE_FAULT_SAMPLES samples of one input (longer than an
  // inference, so every run in progress at the recovery started on the
  // faulted value), then RECOVER clean samples at the full stream rate,
  // paired with the other input. With idle_at_recovery the last recovering
  // sample waits until the engine has finished every run, so that its update
  // finds the engine idle. The stream then stops or keeps going.
  task automatic run_race(input int inp, input int recover, input bit keep_streaming,
                          input bit idle_at_recovery);
    int other, c_beat, c_arr, c_done, c_first, c_start, c_qual;
    logic [31:0] fp;
    bit before_done;
    string tag;
    other = 1 - inp;
    tag   = $sformatf("race %s RECOVER %0d", inp_name(inp), recover);
    if (keep_streaming) tag = {tag, ", stream on"};
    else tag = {tag, ", stream stops"};
    if (idle_at_recovery) tag = {tag, ", engine left idle"};
    set_recover(0, recover);
    set_recover(1, recover);
    clear_all();
    set_irq_en(8'h0E);
    for (int k = 0; k < 3; k++) begin
      send_settled(m_chan[inp], 16'(clean_code(inp)), {tag, ": healthy before"});
      send_settled(m_chan[other], 16'(clean_code(other)), {tag, ": healthy before"});
    end
    wait_ns(WIN_CYCLES * CORE_PS / 1000 + 100);
    check_state({tag, ": before, FZ_RESULT in use"});
    u_axis.min_gap = 0;
    u_axis.max_gap = 0;
    for (int k = 0; k < RACE_FAULT_SAMPLES; k++) begin
      send_beat(m_chan[inp], 16'(m_rail_hi[inp] + int'(trnd(2))));
      send_beat(m_chan[other], 16'(clean_code(other)));
    end
    race_phase = RACE_IDLE;
    race_hold_ok = 1;
    race_busy = 0;
    race_armed = 1;
    for (int k = 0; k < recover; k++) begin
      if (idle_at_recovery && k == recover - 1) wait_core(PIPE_CYCLES + INFER_CYCLES_MAX);
      send_beat(m_chan[inp], 16'(clean_code(inp)));
      if (k < recover - 1) send_beat(m_chan[other], 16'(clean_code(other)));
    end
    soft_check_model(!m_faulted[0] && !m_faulted[1] && m_win, {tag, ": did not recover"});
    if (keep_streaming) begin
      for (int k = 0; k < (WIN_CYCLES + 200) / 8; k++) begin
        send_beat(m_chan[other], 16'(clean_code(other)));
        send_beat(m_chan[inp], 16'(clean_code(inp)));
      end
    end else begin
      // Right after the recovery: SAFE_FEED still in use while no run that
      // started after the recovery has completed (busy or idle engine).
      wait_core(PIPE_CYCLES);
      rd(REG_FP_IN_USE, fp);
      before_done = race_phase == RACE_IDLE || race_phase == RACE_WAIT || race_phase == RACE_RUN;
      if (before_done) begin
        n_race_read++;
        soft_check(fp[16] === 1'b1 && fp[15:0] === 16'(safe_val), $sformatf(
                   "%s: FP_IN_USE 0x%05h right after the recovery, before the first run started after it completed (SAFE_FEED %0d expected)",
                   tag,
                   fp,
                   safe_val
                   ));
      end
    end
    while ($time < m_win_end + 100 * CORE_PS) @(posedge clk);
    race_armed = 0;
    n_race++;
    if (race_busy) n_race_hit++;
    else if (race_phase != RACE_IDLE) n_race_idle++;
    soft_check(race_phase != RACE_IDLE, {tag, ": both healthy bits never reached the engine"});
    if (idle_at_recovery)
      soft_check_model(!race_busy, {tag, ": engine busy at the recovery, idle case not reached"});
    c_beat  = int'((race_clear_time - m_win_start) / CORE_PS);
    c_arr   = int'((race_clear_time - race_arr_time) / CORE_PS);
    c_done  = race_busy ? int'((race_done_time - race_arr_time) / CORE_PS) : -1;
    c_first = race_busy ? int'((race_clear_time - race_done_time) / CORE_PS) : -1;
    c_start = (race_phase >= RACE_RUN) ? int'((race_start_time - race_arr_time) / CORE_PS) : -1;
    c_qual  = (race_phase >= RACE_CLEAR) ? int'((race_qual_time - race_arr_time) / CORE_PS) : -1;
    if (race_phase == RACE_END) begin
      if (c_beat < race_arr_min) race_arr_min = c_beat;
      if (c_beat > race_arr_max) race_arr_max = c_beat;
    end
    $display(
        "%s: engine %s at the recovery; SAFE_ACTIVE cleared %0d cycles after the recovering beat (%0d after both healthy at the engine); run in progress done %0d cycles after the recovery, clear %0d cycles after that; first run with both healthy started %0d, done %0d cycles after the recovery",
        tag, race_busy ? "busy" : "idle", c_beat, c_arr, c_done, c_first, c_start, c_qual);
    soft_check(
        race_phase == RACE_END, $sformatf(
        "%s: SAFE_ACTIVE still set %0d cycles after the recovering beat", tag, WIN_CYCLES + 100));
    soft_check(race_hold_ok, $sformatf(
               "%s: SAFE_FEED went out of use %0d cycles after the recovery reached the engine (engine %s), before the first run started after it completed (started %0d, done %0d cycles after the recovery)",
               tag,
               c_arr,
               race_busy ? "busy" : "idle",
               c_start,
               c_qual
               ));
    if (race_phase == RACE_END) begin
      if (race_busy) begin
        soft_check(race_clear_time <= race_done_time + longint'(INFER_CYCLES_MAX + 4) * CORE_PS,
                   $sformatf(
                   "%s: SAFE_ACTIVE cleared %0d cycles after the run in progress, above one inference (%0d)",
                   tag,
                   c_first,
                   INFER_CYCLES_MAX
                   ));
      end else begin
        soft_check(race_clear_time <= race_arr_time + longint'(INFER_CYCLES_MAX + 4) * CORE_PS,
                   $sformatf(
                   "%s: SAFE_ACTIVE cleared %0d cycles after the recovery, above one inference (%0d)",
                   tag,
                   c_arr,
                   INFER_CYCLES_MAX
                   ));
      end
      // The result of that run is in use from the register stage after it.
      soft_check(race_clear_time <= race_qual_time + longint'(RACE_REG_CYCLES) * CORE_PS, $sformatf(
                 "%s: SAFE_ACTIVE cleared %0d cycles after the first run with both inputs healthy completed, above %0d",
                 tag,
                 c_arr - c_qual,
                 RACE_REG_CYCLES
                 ));
    end
    check_state({tag, ": after the window, FZ_RESULT in use"});
  endtask

  // ---------------------------------------------------------------------------
  // Sample-domain reset while both inputs stream at full rate: C1 flushes, no
  // samples arrive, both inputs go stale, SAFE_FEED is used.
  // ---------------------------------------------------------------------------
  int n_smp_resets = 0;
  longint unsigned n_dropped_in_reset = 0;

  task automatic run_smp_reset();
    bit stop, acc;
    longint unsigned t_last, dropped0;
    int lat_cycles;
    logic [31:0] cause_w;
    logic [15:0] t_code, o_code;
    string tag;
    tag = "sample-domain reset";
    stale_possible = 1;
    // Constant codes: a beat accepted and then flushed by the reset leaves
    // the history as the model has it.
    t_code = 16'(base_code(0));
    o_code = 16'(base_code(1));
    send_beat(m_chan[0], t_code);
    send_beat(m_chan[1], o_code);
    wait_ns(SETTLE_NS);
    set_stale(0, STALE_RST);
    set_stale(1, STALE_RST);
    clear_all();
    set_irq_en(8'h0E);
    send_beat(m_chan[0], t_code);
    send_beat(m_chan[1], o_code);
    wait_ns(SETTLE_NS);
    check_state({tag, ": before"});
    dropped0 = u_axis.n_dropped;
    u_axis.min_gap = 0;
    u_axis.max_gap = 0;
    stop = 0;
    arm_monitor(m_chan[0], m_chan[1]);
    fork
      begin
        while (!stop) begin
          u_axis.send(3'(m_chan[0]), t_code, acc);
          if (acc) model_beat(m_chan[0], t_code);
          if (!stop) begin
            u_axis.send(3'(m_chan[1]), o_code, acc);
            if (acc) model_beat(m_chan[1], o_code);
          end
        end
      end
      begin
        wait_ns(1500 + int'(trnd(100)));
        smp_rst_n = 1'b0;
        stop = 1;
        wait_ns(300);
        smp_rst_n = 1'b1;
      end
    join
    n_smp_resets++;
    n_dropped_in_reset += u_axis.n_dropped - dropped0;
    t_last = u_axis.last_accept_time;
    // Not stale before the limit (a flushed beat may be up to the FIFO depth
    // older than the last accepted one).
    while ($time < t_last + longint'(STALE_RST - 150) * CORE_PS) @(posedge clk);
    rd(REG_SENSE_CAUSE, cause_w);
    soft_check(cause_w[CAUSE_STALE] === 1'b0 && cause_w[8+CAUSE_STALE] === 1'b0, $sformatf(
               "%s: STALE flagged before the limit (SENSE_CAUSE 0x%08h)", tag, cause_w));
    while ($time < t_last + longint'(STALE_RST + STALE_MARGIN) * CORE_PS) @(posedge clk);
    mon_armed  = 0;
    lat_cycles = mon_rose ? int'((mon_time - t_last) / CORE_PS) : -1;
    $display(
        "%s: STALE_LIMIT %0d cycles: first input flagged %0d cycles after the last accepted beat",
        tag, STALE_RST, lat_cycles);
    soft_check(mon_rose && lat_cycles >= STALE_RST - 150 && lat_cycles <= STALE_RST + STALE_MARGIN,
               $sformatf(
               "%s: IRQ %0d cycles after the last beat, limit %0d", tag, lat_cycles, STALE_RST));
    model_stale(0);
    model_stale(1);
    check_state({tag, ": both inputs stale"});
    // Streaming resumes: recovery after RECOVER clean samples of each input.
    for (int k = 0; k < m_recover[0] + 1 || k < m_recover[1] + 1; k++) begin
      send_settled(m_chan[0], t_code, {tag, ": recovery"});
      send_settled(m_chan[1], o_code, {tag, ": recovery"});
    end
    soft_check_model(!m_faulted[0] && !m_faulted[1], {tag, ": did not recover"});
    set_stale(0, STALE_DEFAULT);
    set_stale(1, STALE_DEFAULT);
    stale_possible = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Random phase: random codes of every class on random inputs, other
  // channels, W1C of random bits; every beat checked.
  // ---------------------------------------------------------------------------
  task automatic run_random(input int n_beats);
    int inp, kind, code, chan;
    logic [15:0] data;
    for (int n = 0; n < n_beats; n++) begin
      kind = int'(trnd(100));
      inp  = int'(trnd(2));
      if (kind < 8) begin
        chan = 2 + int'(trnd(6));
        data = 16'(trnd(65536));
      end else begin
        chan = m_chan[inp];
        if (kind < 70) code = clean_code(inp);
        else if (kind < 78) code = m_rail_lo[inp] + 1 + int'(trnd(4078 - m_rail_lo[inp]));
        else if (kind < 84) code = int'(trnd(m_rail_lo[inp] + 1));
        else if (kind < 90) code = m_rail_hi[inp] + int'(trnd(4096 - m_rail_hi[inp]));
        else if (kind < 94) code = int'(trnd(4096)) | (int'(1 + trnd(15)) << 12);
        else code = m_rail_lo[inp] + 1 + int'(trnd(620 - m_rail_lo[inp]));
        data = 16'(code);
      end
      send_settled(chan, data, $sformatf("random beat %0d", n));
      kind = int'(trnd(100));
      if (kind < 5) begin
        w1c_cause(32'(trnd(32'hFFFF_FFFF)), 4'(trnd(16)));
        check_state($sformatf("random beat %0d: SENSE_CAUSE W1C", n));
      end else if (kind < 10) begin
        w1c_irq(32'(trnd(32'hFFFF_FFFF)), 4'(trnd(16)));
        check_state($sformatf("random beat %0d: IRQ_STATUS W1C", n));
      end else if (kind < 13) begin
        set_irq_en(8'(trnd(16)) & 8'h0E);
        check_state($sformatf("random beat %0d: IRQ_ENABLE", n));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int lat, lat_max, worst, r_cfg, n_random, var_cnt, sign, mid_off, later_off;
    logic [31:0] data;
    string tag;
    u_clk.watchdog_limit = 4_000_000;
    tb_rng = 32'h1357_9BDF ^ (seed * 32'h0002_0005 + 32'h19);
    if (tb_rng == 0) tb_rng = 1;
    for (int m = 0; m < 3; m++) begin
      for (int i = 0; i < 2; i++) begin
        for (int c = 0; c < 4; c++) lat_tab[m][i][c] = -1;
      end
    end
    if (!$value$plusargs("random=%d", n_random)) n_random = N_RANDOM_DEFAULT;
    model_reset();
    safe_val = SAFE_FEED_DEFAULT;
    power_on_reset();
    mon_safe_en = 1;

    // Reset state: both inputs faulted with no cause bit, SAFE_FEED in use.
    check_state("after reset");
    safe_val = 9000 + int'(trnd(6000));
    wr(REG_SAFE_FEED, 32'(safe_val));
    check_state("SAFE_FEED written (live register)");

    // Power-on recovery with the default RECOVER = 16.
    set_irq_en(8'h0E);
    for (int k = 0; k < 17; k++) begin
      send_settled(m_chan[0], 16'(clean_code(0)), $sformatf("power-on sample %0d", k));
      send_settled(m_chan[1], 16'(clean_code(1)), $sformatf("power-on sample %0d", k));
    end
    soft_check_model(!m_faulted[0] && !m_faulted[1], "inputs not healthy after 16 samples");

    // RECOVER and SPIKE_TH for the rest of the run.
    r_cfg = 3 + seed % 4;
    set_recover(0, r_cfg);
    set_recover(1, r_cfg);
    set_spike(0, 180 + 20 * (seed % 3));
    set_spike(1, 180 + 20 * (seed % 3));
    $display("top_faults: RECOVER %0d, SPIKE_TH %0d, SAFE_FEED %0d", r_cfg, m_spike_th[0],
             safe_val);

    // -------------------------------------------------------------------------
    // Directed faults, settled: each cause on each input where it applies.
    // -------------------------------------------------------------------------
    var_cnt = 0;
    for (int inp = 0; inp < 2; inp++) begin
      for (int variant = 0; variant < 3; variant++) begin
        tag = $sformatf("settled %s rail variant %0d", inp_name(inp), variant);
        clear_all();
        // Alternate between the IRQ enabled and masked.
        set_irq_en((var_cnt % 2 == 0) ? 8'(1 << (IRQ_T_FAULT + inp)) | 8'h08 : 8'h00);
        var_cnt++;
        build_fault(inp, CAUSE_RAIL, variant, 1'b1, 2, m_recover[inp] + 1, 1'b0);
        run_settled(inp, CAUSE_RAIL, tag, lat);
      end
      // W1C and mask, with the rail cause of this input set.
      tag = $sformatf("W1C %s", inp_name(inp));
      clear_all();
      set_irq_en(8'h00);
      build_fault(inp, CAUSE_RAIL, 1, 1'b1, 1, 0, 1'b0);
      run_settled(inp, CAUSE_RAIL, tag, lat);
      soft_check(irq === 1'b0, {tag, ": o_irq high with IRQ_ENABLE 0"});
      set_irq_en(8'(1 << (IRQ_T_FAULT + inp)));
      wait_core(4);
      soft_check(irq === 1'b1, {tag, ": o_irq low with the fault bit enabled"});
      check_state({tag, ": enabled"});
      w1c_irq(32'h0, 4'hF);
      check_state({tag, ": IRQ_STATUS write 0 clears nothing"});
      w1c_irq(32'hFF, 4'hE);
      check_state({tag, ": IRQ_STATUS W1C without strobe on byte 0"});
      w1c_cause(32'hFFFF_FFFF, (inp == 0) ? 4'b1110 : 4'b1101);
      check_state({tag, ": SENSE_CAUSE W1C with the input's byte not strobed"});
      w1c_cause(32'(1 << (8 * (1 - inp) + CAUSE_RAIL)), 4'hF);
      check_state({tag, ": SENSE_CAUSE W1C of the other input's bit"});
      w1c_cause(32'(1 << (8 * inp + CAUSE_RAIL)), 4'hF);
      check_state({tag, ": SENSE_CAUSE W1C"});
      w1c_irq(32'(1 << (IRQ_T_FAULT + inp)), 4'h1);
      wait_core(4);
      soft_check(irq === 1'b0, {tag, ": o_irq high after W1C"});
      check_state({tag, ": IRQ_STATUS W1C"});
      // The fault persists: the next rail sample sets the bits again.
      send_settled(m_chan[inp], 16'(m_rail_hi[inp]), {tag, ": fault persists"});
      soft_check(irq === 1'b1, {tag, ": o_irq not set again by the persisting fault"});
      for (int k = 0; k < m_recover[inp] + 1; k++) begin
        send_settled(m_chan[inp], 16'(clean_code(inp)), {tag, ": recovery"});
        send_settled(m_chan[1-inp], 16'(clean_code(1 - inp)), {tag, ": recovery"});
      end
      // Loop below 4 mA (oxygen; on temperature LOOP_MIN = 0 disables it, then
      // it is enabled for one pass).
      tag = $sformatf("settled %s loop", inp_name(inp));
      clear_all();
      set_irq_en(8'h0E);
      if (inp == 0) begin
        build_fault(0, CAUSE_LOOP, 0, 1'b1, 2, 2, 1'b0);
        for (int k = seq_onset; k < seq_onset + 6; k++) begin
          if (seq_target[k]) seq_data[k] = 16'(619);
        end
        run_settled(0, -1, "settled temp loop disabled (LOOP_MIN 0)", lat);
        soft_check_model(m_cause[0] == 4'b0 && !m_faulted[0],
                         "temp: code 619 faulted with LOOP_MIN 0");
        set_loop(0, 620);
      end
      build_fault(inp, CAUSE_LOOP, 0, 1'b1, 2, m_recover[inp] + 1, 1'b0);
      run_settled(inp, CAUSE_LOOP, tag, lat);
      // Loop boundary: LOOP_MIN itself is clean.
      seq_n = 0;
      for (int k = 0; k < 3; k++) seq_add_target(inp, 16'(m_loop_min[inp]), 1'b1);
      for (int k = 0; k < m_recover[inp] + 1; k++) seq_add_target(inp, 16'(clean_code(inp)), 1'b1);
      clear_all();
      run_settled(inp, -1, {tag, ": code LOOP_MIN is clean"}, lat);
      if (inp == 0) set_loop(0, 0);
      // Rail boundaries: RAIL_LO + 1 and RAIL_HI - 1 are clean (temperature;
      // on oxygen RAIL_LO + 1 is below LOOP_MIN).
      if (inp == 0) begin
        seq_n = 0;
        for (int k = 0; k < 2; k++) seq_add_target(0, 16'(m_rail_lo[0] + 1), 1'b1);
        for (int k = 0; k < 2; k++) seq_add_target(0, 16'(m_rail_hi[0] - 1), 1'b1);
        for (int k = 0; k < m_recover[0] + 1; k++) seq_add_target(0, 16'(clean_code(0)), 1'b1);
        clear_all();
        run_settled(0, -1, "settled temp rail boundaries", lat);
      end
      // Spike: exactly SPIKE_TH is not a spike; one code more is.
      for (int variant = 0; variant < 2; variant++) begin
        tag = $sformatf("settled %s spike %s", inp_name(inp), (variant == 0) ? "up" : "down");
        clear_all();
        set_irq_en((var_cnt % 2 == 0) ? 8'(1 << (IRQ_T_FAULT + inp)) : 8'h00);
        var_cnt++;
        // Differences to the neighbours of (TH, TH), (TH, TH + 1) and
        // (TH + 1, TH): not a spike, both sides must exceed the threshold.
        sign  = (variant == 0) ? 1 : -1;
        seq_n = 0;
        for (int side = 0; side < 3; side++) begin
          mid_off   = m_spike_th[inp] + ((side == 2) ? 1 : 0);
          later_off = (side == 1) ? -1 : ((side == 2) ? 1 : 0);
          seq_add_target(inp, 16'(base_code(inp)), 1'b1);
          seq_add_target(inp, 16'(base_code(inp)), 1'b1);
          seq_add_target(inp, 16'(base_code(inp) + sign * mid_off), 1'b1);
          seq_add_target(inp, 16'(base_code(inp) + sign * later_off), 1'b1);
        end
        seq_add_target(inp, 16'(base_code(inp)), 1'b1);
        run_settled(inp, -1, {tag, ": difference SPIKE_TH"}, lat);
        soft_check_model(m_cause[inp] == 4'b0, {tag, ": flagged the threshold itself"});
        build_fault(inp, CAUSE_SPIKE, variant, 1'b1, 2, m_recover[inp] + 2, 1'b1);
        run_settled(inp, CAUSE_SPIKE, tag, lat);
      end
    end

    // -------------------------------------------------------------------------
    // Other channels: counted and dropped, never seen by either input.
    // -------------------------------------------------------------------------
    clear_all();
    set_irq_en(8'h0E);
    for (int k = 0; k < 12; k++) begin
      send_settled(m_chan[0], 16'(base_code(0)), "other channels: temp");
      case (k % 4)
        0: data = 32'h0000;
        1: data = 32'h0FFF;
        2: data = 32'hF000;
        default: data = 32'(base_code(0) + 1000);
      endcase
      send_settled(2 + (k % 6), data[15:0], "other channels");
      send_settled(m_chan[1], 16'(base_code(1)), "other channels: oxygen");
    end
    soft_check_model(m_cause[0] == 4'b0 && m_cause[1] == 4'b0,
                     "other channel beats caused a fault");

    // -------------------------------------------------------------------------
    // Streamed faults at full rate: paired (both inputs) and solo (the input
    // alone at 100 Msample/s, the worst case in samples).
    // -------------------------------------------------------------------------
    for (int inp = 0; inp < 2; inp++) begin
      if (inp == 0) set_loop(0, 620);
      for (int cause = 0; cause < 3; cause++) begin
        run_stream(inp, cause, 1'b0, lat);
        run_stream(inp, cause, 1'b1, lat);
      end
      if (inp == 0) set_loop(0, 0);
      // The solo run leaves the other input silent: one clean sample of it.
      send_settled(m_chan[1-inp], 16'(clean_code(1 - inp)), "after the solo runs");
    end
    u_axis.max_gap = 0;

    // -------------------------------------------------------------------------
    // Recovery completing during an inference (RECOVER 1..3 at full rate),
    // and with the engine left idle before the recovering sample.
    // -------------------------------------------------------------------------
    for (int inp = 0; inp < 2; inp++) begin
      for (int rec = 1; rec <= 3; rec++) begin
        run_race(inp, rec, (rec + inp + seed) % 2 == 0, 1'b0);
        run_race(inp, rec, (rec + inp + seed) % 2 == 1, 1'b1);
      end
    end
    run_race(int'(trnd(2)), 1 + int'(trnd(3)), 1'b1, 1'b0);
    run_race(int'(trnd(2)), 1 + int'(trnd(3)), 1'b0, 1'b0);
    set_recover(0, r_cfg);
    set_recover(1, r_cfg);
    for (int k = 0; k < r_cfg + 1; k++) begin
      send_settled(m_chan[0], 16'(clean_code(0)), "after the race cases");
      send_settled(m_chan[1], 16'(clean_code(1)), "after the race cases");
    end

    // -------------------------------------------------------------------------
    // Stale on each input, then a sample-domain reset during streaming.
    // -------------------------------------------------------------------------
    run_stale(0);
    run_stale(1);
    run_smp_reset();

    // -------------------------------------------------------------------------
    // Random phase, then RECOVER = 0 (behaves as 1).
    // -------------------------------------------------------------------------
    clear_all();
    set_irq_en(8'h0E);
    run_random(n_random);
    set_recover(0, 0);
    set_recover(1, 0);
    for (int k = 0; k < 2; k++) begin
      send_settled(m_chan[0], 16'(m_rail_hi[0]), "RECOVER 0: fault");
      send_settled(m_chan[0], 16'(m_rail_hi[0]), "RECOVER 0: fault");
      send_settled(m_chan[0], 16'(clean_code(0)), "RECOVER 0: one clean sample recovers");
      send_settled(m_chan[1], 16'(clean_code(1)), "RECOVER 0: oxygen");
    end
    soft_check_model(!m_faulted[0], "RECOVER 0 did not recover after one clean sample");

    // -------------------------------------------------------------------------
    // Report
    // -------------------------------------------------------------------------
    // RAIL, LOOP, SPIKE in samples against the target of 8; STALE, which has
    // no sample to count by, in core cycles against its limit.
    lat_max = 0;
    for (int m = 0; m < 3; m++) begin
      for (int i = 0; i < 2; i++) begin
        for (int c = 0; c < 3; c++) begin
          if (lat_tab[m][i][c] >= 0) begin
            $display(
                "latency %s %s %s: %0d samples",
                (m == MODE_SETTLED) ? "settled" : (m == MODE_PAIRED) ? "streamed-paired" : "streamed-solo",
                inp_name(i), cause_name(c), lat_tab[m][i][c]);
            if (lat_tab[m][i][c] > lat_max) lat_max = lat_tab[m][i][c];
          end
        end
      end
    end
    for (int c = 0; c < 3; c++) begin
      worst = -1;
      for (int m = 0; m < 3; m++) begin
        for (int i = 0; i < 2; i++) begin
          if (lat_tab[m][i][c] > worst) worst = lat_tab[m][i][c];
        end
      end
      $display("FIGURE fault_latency_%s_samples=%0d", cause_name(c), worst);
    end
    $display("FIGURE fault_latency_max_samples=%0d target=%0d", lat_max, LAT_TARGET);
    $display("FIGURE stale_latency_cycles=%0d limit=%0d", stale_lat_max, STALE_TEST);
    $display("FIGURE stale_latency_over_nominal_cycles=%0d bound=%0d (%0d STALE cases)",
             stale_excess_max, STALE_BOUND, n_stale_cases);
    $display(
        "cover: every fault cause on each input: temp rail=%0d loop=%0d spike=%0d stale=%0d, oxygen rail=%0d loop=%0d spike=%0d stale=%0d",
        cov_cause[0], cov_cause[1], cov_cause[2], cov_cause[3], cov_cause[4], cov_cause[5],
        cov_cause[6], cov_cause[7]);
    $display(
        "cover: recoveries=%0d other_channel_beats=%0d sample_domain_resets=%0d beats_dropped_in_reset=%0d",
        n_recoveries, m_other, n_smp_resets, n_dropped_in_reset);
    for (int j = 0; j < 8; j++) begin
      soft_check_cover(cov_cause[j] > 0, $sformatf(
                       "%s %s never flagged", inp_name(j / 4), cause_name(j % 4)));
    end
    soft_check_cover(n_recoveries > 0 && m_other > 0 && n_smp_resets > 0, "a count is zero");
    $display(
        "FIGURE safe_clear_after_recovery_cycles min=%0d max=%0d (recovery windows %0d, cleared in %0d, window %0d cycles)",
        clr_min, clr_max, n_win, n_win_fell, WIN_CYCLES);
    $display(
        "FIGURE race_safe_clear_after_recovery_cycles min=%0d max=%0d (race cases %0d, recovery during an inference %0d, engine idle at the recovery %0d, reads right after recovery %0d)",
        race_arr_min, race_arr_max, n_race, n_race_hit, n_race_idle, n_race_read);
    $display(
        "top_faults: o_safe_active monitored on %0d core cycles, %0d rises; %0d register checks inside a recovery window (%0d with SAFE_FEED still in use)",
        n_cyc_checks, n_safe_rises, n_either, n_either_safe);
    soft_check_cover(
        n_race_hit > 0 && n_race_idle > 0 && n_race_read > 0 && n_win_fell > 0 && n_either_safe > 0,
        $sformatf(
        "race hits %0d, engine idle %0d, reads right after recovery %0d, windows cleared %0d, SAFE_FEED seen in a window %0d",
        n_race_hit,
        n_race_idle,
        n_race_read,
        n_win_fell,
        n_either_safe
        ));
    soft_check(n_lat_runs > 0 && lat_max != LAT_NONE, "latency: not measured for every run");
    soft_check(lat_max <= LAT_TARGET, $sformatf(
               "RAIL/LOOP/SPIKE latency %0d samples above the target %0d", lat_max, LAT_TARGET));
    soft_check(n_stale_cases == 8 && stale_excess_max >= 0 && stale_excess_max <= STALE_BOUND,
               $sformatf(
               "STALE latency %0d cycles over the nominal instant, bound %0d (%0d of 8 cases run)",
               stale_excess_max,
               STALE_BOUND,
               n_stale_cases
               ));
    $display(
        "top_faults: %0d samples modelled, %0d beats sent; %0d design checks (%0d of them consistency checks between DUT outputs), %0d model self-checks, %0d cover checks, %0d core cycles monitored; %0d failed, model resynchronized %0d times",
        n_model_samples, u_axis.n_sent, n_checks, n_cons_checks, n_model_checks, n_cover_checks,
        n_cyc_checks, n_fail, n_resync);
    if (n_fail != 0) begin
      $display(
          "FAIL top_faults (seed %0d): %0d failures in %0d design checks, %0d model self-checks, %0d cover checks and the cycle monitors",
          seed, n_fail, n_checks, n_model_checks, n_cover_checks);
      $fatal(1, "test failed");
    end
    $display(
        "PASS top_faults (seed %0d, %0d design checks, %0d model self-checks, fault latency max %0d samples, target %0d, STALE %0d cycles, limit %0d)",
        seed, n_checks, n_model_checks, lat_max, LAT_TARGET, stale_lat_max, STALE_TEST);
    $finish;
  end
endmodule
