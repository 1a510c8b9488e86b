// Unit test of feed_divider: random and corner operands (num < den * 2^16)
// against integer division computed here, start-to-done latency bound
// QUO_W + 2, busy and done protocol, back-to-back starts, reset during an
// operation. Random initial state in Verilator, X start in Icarus.
`timescale 1ps / 1ps

module tb_divider;
  import feed_pkg::*;

  localparam int NUM_W = 34;
  localparam int DEN_W = 18;
  localparam int QUO_W = 16;
  localparam int LAT_MAX = QUO_W + 2;
  localparam int N_RANDOM = 20000;
  localparam longint WATCHDOG = 2_000_000;

  logic clk;
  logic rst_n;
  logic start;
  logic [NUM_W-1:0] num;
  logic [DEN_W-1:0] den;
  logic busy;
  logic done;
  logic [QUO_W-1:0] quotient;

  `include "tb_util.svh"
  logic [63:0] rng64_state;  // 64-bit xorshift (13, 7, 17) for wide operands
  longint cyc;
  int n_checked;
  int n_corner;
  int lat_max_seen;
  int lat_min_seen;
  int n_resets;

  // monitor state
  logic in_op;
  longint start_cyc;
  logic [QUO_W-1:0] exp_q;
  logic prev_rst_n;
  logic done_seen;

  feed_divider dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_num(num),
      .i_den(den),
      .o_busy(busy),
      .o_done(done),
      .o_quotient(quotient)
  );

  initial clk = 1'b0;
  always #1250 clk = ~clk;

  function automatic logic [63:0] rnd64();
    rng64_state = rng64_state ^ (rng64_state << 13);
    rng64_state = rng64_state ^ (rng64_state >> 7);
    rng64_state = rng64_state ^ (rng64_state << 17);
    return rng64_state;
  endfunction

  // Independent expected value: 64-bit integer division.
  function automatic logic [QUO_W-1:0] ref_div(logic [NUM_W-1:0] n, logic [DEN_W-1:0] d);
    logic [63:0] q;
    q = {30'd0, n} / {46'd0, d};
    return q[QUO_W-1:0];
  endfunction

  // Random denominator from several distributions, nonzero.
  function automatic logic [DEN_W-1:0] rnd_den();
    logic [63:0] r;
    logic [DEN_W-1:0] d;
    r = rnd64();
    case (r[2:0])
      3'd0: d = DEN_W'(r[63:58] + 1);
      3'd1: d = DEN_W'(1) << r[40:37];
      3'd2: d = (DEN_W'(1) << (r[40:37] + 2)) - DEN_W'(1);
      3'd3: d = DEN_W'(r[30:18] | 13'h1);
      default: d = r[DEN_W+20:21];
    endcase
    if (d == 0) d = 1;
    return d;
  endfunction

  function automatic logic [NUM_W-1:0] rnd_num(logic [DEN_W-1:0] d);
    logic [63:0] lim;
    logic [63:0] r;
    lim = {46'd0, d} << QUO_W;  // num < lim
    r   = rnd64();
    case (r[1:0])
      2'd0: return NUM_W'(lim - 64'd1 - (r[63:40] % lim));
      2'd1: return NUM_W'(r[63:40] % lim);
      default: return NUM_W'(r[63:20] % lim);
    endcase
  endfunction

  always @(posedge clk) cyc <= cyc + 1;

  // Protocol monitor: every sampled value belongs to the cycle before this edge.
  always @(posedge clk) begin
    prev_rst_n <= rst_n;
    if (!prev_rst_n && cyc > 2) begin
      // the cycle after a reset cycle: idle
      if (busy !== 1'b0 || done !== 1'b0) begin
        fail($sformatf("cycle %0d: busy=%b done=%b in the cycle after reset", cyc, busy, done));
      end
    end
    if (!rst_n) begin
      in_op = 1'b0;
    end else if (prev_rst_n) begin
      if (done === 1'b1) begin
        if (!in_op) begin
          fail($sformatf("cycle %0d: o_done without an operation", cyc));
        end else begin
          if (cyc - start_cyc > LAT_MAX) begin
            fail($sformatf("cycle %0d: latency %0d > %0d", cyc, cyc - start_cyc, LAT_MAX));
          end
          if (int'(cyc - start_cyc) > lat_max_seen) lat_max_seen = int'(cyc - start_cyc);
          if (int'(cyc - start_cyc) < lat_min_seen) lat_min_seen = int'(cyc - start_cyc);
          if (quotient !== exp_q) begin
            fail($sformatf(
                 "cycle %0d: num=%0d den=%0d quotient=%0d expected %0d",
                 cyc,
                 num,
                 den,
                 quotient,
                 exp_q
                 ));
          end
          n_checked = n_checked + 1;
          n_checks = n_checks + 1;
          in_op = 1'b0;
          done_seen = 1'b1;
        end
      end else if (done !== 1'b0) begin
        fail($sformatf("cycle %0d: o_done=%b", cyc, done));
      end
      if (in_op && cyc > start_cyc && busy !== 1'b1) begin
        fail($sformatf("cycle %0d: o_busy=%b during an operation", cyc, busy));
      end
      if (!in_op && done !== 1'b1 && busy !== 1'b0 && !start) begin
        fail($sformatf("cycle %0d: o_busy=%b while idle", cyc, busy));
      end
      if (start === 1'b1) begin
        if (busy !== 1'b0 || in_op) begin
          fail($sformatf("cycle %0d: testbench started while busy", cyc));
        end
        in_op = 1'b1;
        start_cyc = cyc;
        exp_q = ref_div(num, den);
      end
      if (in_op && cyc - start_cyc > LAT_MAX + 1) begin
        fail($sformatf("cycle %0d: no o_done %0d cycles after start", cyc, cyc - start_cyc));
        in_op = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cyc > WATCHDOG) begin
      fail_stop($sformatf("watchdog: %0d cycles", cyc));
    end
  end

  // One division: start in one cycle, wait for done, then gap cycles idle.
  task automatic divide(input logic [NUM_W-1:0] n, input logic [DEN_W-1:0] d, input int gap);
    int guard;
    num   <= n;
    den   <= d;
    start <= 1'b1;
    done_seen = 1'b0;
    @(posedge clk);
    start <= 1'b0;
    guard = 0;
    while (!done_seen && guard < LAT_MAX + 4) begin
      @(posedge clk);
      guard = guard + 1;
    end
    if (!done_seen) begin
      fail($sformatf("no o_done for num=%0d den=%0d", n, d));
    end
    repeat (gap) @(posedge clk);
  endtask

  task automatic corner(input logic [63:0] n, input logic [63:0] d);
    divide(NUM_W'(n), DEN_W'(d), 0);
    n_corner = n_corner + 1;
  endtask

  initial begin
    logic [63:0] r;
    logic [DEN_W-1:0] d;
    logic [63:0] dmax;
    tb_name = "tb_divider";
    seed = read_seed();
    rng64_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'd0, seed};
    cyc = 0;
    n_checked = 0;
    n_corner = 0;
    n_resets = 0;
    lat_max_seen = 0;
    lat_min_seen = 1000;
    in_op = 1'b0;
    start_cyc = 0;
    exp_q = '0;
    prev_rst_n = 1'b0;
    done_seen = 1'b0;
    start = 1'b0;
    num = '0;
    den = 18'd1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Corner operands.
    dmax = (64'd1 << DEN_W) - 1;
    corner(0, 1);
    corner(1, 1);
    corner(65535, 1);
    corner(0, dmax);
    corner((dmax << QUO_W) - 1, dmax);
    corner(dmax << (QUO_W - 1), dmax);
    corner((dmax << (QUO_W - 1)) - 1, dmax);
    corner(131071, 2);
    corner(131070, 2);
    corner(65536, 2);
    corner(32768 * 3, 3);
    corner(32768 * 3 - 1, 3);
    corner(32768 * 163840 + 81920, 163840);  // height defuzz, 5 x 1.0, FP 1.0
    corner(32768 * 163840 + 81919, 163840);
    corner(65535 * 32768, 65535);  // full-range ramp, degree below 1.0
    corner(65534 * 32768, 65535);
    corner(32767, 32768);
    corner(1, 2);
    for (int k = 0; k < DEN_W; k++) begin
      d = DEN_W'(64'd1 << k);
      corner(({46'd0, d} << QUO_W) - 1, {46'd0, d});
      corner({46'd0, d} * 64'd43690, {46'd0, d});
      if (k > 0) corner(({46'd0, d} << QUO_W) - (64'd1 << QUO_W) - 1, {46'd0, d} - 64'd1);
    end
    $display("INFO corner operands: %0d", n_corner);

    // Random operands, random gaps, back to back half of the time.
    for (int k = 0; k < N_RANDOM; k++) begin
      r = rnd64();
      d = rnd_den();
      divide(rnd_num(d), d, (r[0] ? 0 : int'(r[5:4])));
      // Reset during an operation, now and then.
      if (k % 2000 == 1000) begin
        d = rnd_den();
        num   <= rnd_num(d);
        den   <= d;
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        repeat (1 + int'(r[10:8])) @(posedge clk);  // 1..8 cycles, before radix-2 completion
        rst_n <= 1'b0;
        repeat (1 + int'(r[13:12])) @(posedge clk);
        rst_n <= 1'b1;
        n_resets  = n_resets + 1;
        // No done may follow; busy low (checked by the monitor).
        done_seen = 1'b0;
        repeat (LAT_MAX + 4) @(posedge clk);
        if (done_seen) begin
          fail($sformatf("o_done after a reset during an operation"));
        end
      end
    end
    repeat (4) @(posedge clk);
    $display("INFO divisions checked: %0d (corner %0d, random %0d), resets in operation: %0d",
             n_checked, n_corner, N_RANDOM, n_resets);
    $display("INFO latency start->done: min %0d max %0d cycles (bound %0d)", lat_min_seen,
             lat_max_seen, LAT_MAX);
    if (n_checked != n_corner + N_RANDOM) begin
      fail($sformatf("checked %0d divisions, expected %0d", n_checked, n_corner + N_RANDOM));
    end
    cover_point("corner_operands", n_corner);
    cover_point("reset_during_operation", n_resets);
    tb_finish();
  end
endmodule
