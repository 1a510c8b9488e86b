// AXI4-Stream source bus-functional model: send(channel, code) with random
// tvalid gaps, beat held stable under backpressure, stall-cycle counter and
// a protocol monitor (tready known, 0 in reset and changing only at clock
// edges). A beat in flight when the stream reset asserts is dropped (tvalid
// falls in reset) and reported as not accepted.
`timescale 1ps / 1ps

module axis_source_bfm #(
    parameter int TIMEOUT = 200000
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_tvalid,
    output logic [15:0] o_tdata,
    output logic [ 2:0] o_tuser,
    input  logic        i_tready
);

  int unsigned max_gap = 0;  // idle cycles before each beat, 0..max_gap
  int unsigned min_gap = 0;

  longint unsigned n_sent = 0;  // beats accepted
  longint unsigned n_dropped = 0;  // beats abandoned by a stream reset
  longint unsigned n_stall = 0;  // cycles tvalid & !tready (backpressure)
  longint unsigned last_accept_time = 0;  // ps
  longint unsigned n_sent_chan[8];

  function automatic int seed_from_plusarg();
    int seed_val;
    if (!$value$plusargs("seed=%d", seed_val)) seed_val = 1;
    return seed_val;
  endfunction

  function automatic int unsigned rng_start_state();
    int unsigned state;
    state = 32'h85EB_CA6B ^ (seed_from_plusarg() * 32'h0001_0003 + 32'h77);
    if (state == 0) state = 1;
    return state;
  endfunction

  // Both set by their declarations, before any initial block runs.
  int seed_arg = seed_from_plusarg();
  int unsigned rng_state = rng_start_state();

  function automatic int unsigned rnd(input int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    if (range == 0) return 0;
    return rng_state % range;
  endfunction

  task automatic bfm_fail(input string msg);
    $display("FAIL axis_source_bfm @%0t ps: %s", $time, msg);
    $fatal(1, "axis_source_bfm failure");
  endtask

  initial begin
    for (int i = 0; i < 8; i++) n_sent_chan[i] = 0;
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tuser  = '0;
  end

  // Send one beat; returns when it was accepted (accepted = 1) or abandoned
  // because the stream reset asserted (accepted = 0).
  // Outputs change 1 ps after a sample-clock edge (blocking assignments), so
  // the DUT always samples them one full cycle after they were set.
  task automatic send(input logic [2:0] chan, input logic [15:0] data, output bit accepted);
    int unsigned gap;
    int cyc;
    bit done;
    bit in_reset;
    bit taken;
    gap = min_gap + rnd(max_gap - min_gap + 1);
    while (!i_rst_n) begin
      @(posedge i_clk);
      #1;
    end
    repeat (gap) begin
      @(posedge i_clk);
      #1;
    end
    o_tvalid = 1'b1;
    o_tdata = data;
    o_tuser = chan;
    done = 0;
    accepted = 0;
    cyc = 0;
    while (!done) begin
      @(posedge i_clk);
      in_reset = !i_rst_n;
      taken = o_tvalid && i_tready;
      #1;
      if (in_reset) begin
        done = 1;
        n_dropped++;
        o_tvalid = 1'b0;
      end else if (taken) begin
        done = 1;
        accepted = 1;
        n_sent++;
        n_sent_chan[chan]++;
        last_accept_time = $time;
        o_tvalid = 1'b0;
        o_tdata = 16'(rnd(65536));
        o_tuser = 3'(rnd(8));
      end
      cyc++;
      if (cyc > TIMEOUT) bfm_fail("beat not accepted within the timeout");
    end
  endtask

  // Send until accepted (retries after a stream reset).
  task automatic send_retry(input logic [2:0] chan, input logic [15:0] data);
    bit acc;
    acc = 0;
    while (!acc) send(chan, data, acc);
  endtask

  // Protocol monitor.
  bit stall_q = 0;
  logic [15:0] tdata_q;
  logic [2:0] tuser_q;
  bit rst_seen = 0;
  // tready is a flop of the sample domain with a synchronous reset from the
  // domain's reset bridge, which the raw reset clears asynchronously: the
  // value after the first edge in reset is 0. At power-on the raw reset is
  // low from time 0 with no falling edge to clear the bridge, so the flop
  // clears one edge later.
  int rst_low_edges = 0;
  bit first_rst_done = 0;
  longint unsigned n_tready_rst_checks = 0;
  longint unsigned n_tready_changes = 0;
  longint unsigned last_edge_time = 0;  // ps, last rising edge of i_clk

  function automatic bit tready_in_reset();
    if (!first_rst_done) return rst_low_edges >= 2;
    return rst_low_edges >= 1;
  endfunction

  always @(posedge i_clk) begin
    last_edge_time = $time;
    if (!i_rst_n) begin
      if (tready_in_reset()) begin
        n_tready_rst_checks <= n_tready_rst_checks + 1;
        if (i_tready !== 1'b0)
          bfm_fail($sformatf("tready %b while the stream reset is low", i_tready));
      end
      if (rst_low_edges < 1000) rst_low_edges <= rst_low_edges + 1;
    end else if (i_rst_n === 1'b1 && rst_low_edges != 0) begin
      // First edge out of reset: tready was set at an edge in reset.
      if (tready_in_reset()) begin
        n_tready_rst_checks <= n_tready_rst_checks + 1;
        if (i_tready !== 1'b0)
          bfm_fail($sformatf("tready %b at the first edge after the stream reset", i_tready));
      end
      first_rst_done <= 1'b1;
      rst_low_edges  <= 0;
    end
  end

  // tready is registered: any change away from a rising edge of the sample
  // clock (a combinational path or a flop on another clock) is a failure.
  always @(i_tready) begin
    if (rst_seen && $time != last_edge_time) begin
      bfm_fail($sformatf(
               "tready changed to %b away from a sample-clock edge (last edge @%0t ps)",
               i_tready,
               last_edge_time
               ));
    end
    n_tready_changes++;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rst_seen <= 1'b1;
      stall_q  <= 1'b0;
    end else if (rst_seen) begin
      if ((^i_tready) === 1'bx) bfm_fail("unknown tready out of reset");
      if (stall_q && (!o_tvalid || o_tdata != tdata_q || o_tuser != tuser_q))
        bfm_fail("beat changed or withdrawn before tready");
      if (o_tvalid && !i_tready) n_stall <= n_stall + 1;
      stall_q <= o_tvalid && !i_tready;
      tdata_q <= o_tdata;
      tuser_q <= o_tuser;
    end
  end

  final
    $display(
        "axis_source_bfm: %0d beats sent, %0d dropped, %0d tready reset checks, %0d %s",
        n_sent,
        n_dropped,
        n_tready_rst_checks,
        n_tready_changes,
        "tready edges checked"
    );
endmodule
