// Clock generator for the feed_ctrl top-level testbenches: core 400 MHz,
// sample 100 MHz, timebase 50 MHz, each with a random start phase; the sample
// and timebase periods carry a small seed-dependent offset (< 0.1 %) so that
// the phase between the domains sweeps during a run. Holds the cycle
// watchdog that ends a hung test with FAIL; tb_clk_stop stops the timebase.
`timescale 1ps / 1ps

module tb_clk_gen #(
    parameter int CORE_PS = 2500,
    parameter int SMP_PS  = 10000,
    parameter int TB_PS   = 20000
) (
    output logic o_clk,
    output logic o_smp_clk,
    output logic o_tb_clk
);

  longint unsigned watchdog_limit = 4_000_000;  // core cycles
  longint unsigned core_cycles = 0;
  // 1: the timebase clock stops low at the end of its current high phase;
  // back to 0: it restarts after a full low phase.
  bit tb_clk_stop = 1'b0;

  function automatic int seed_from_plusarg();
    int seed_val;
    if (!$value$plusargs("seed=%d", seed_val)) seed_val = 1;
    return seed_val;
  endfunction

  function automatic int unsigned rng_start_state();
    int unsigned state;
    state = 32'hC2B2_AE35 ^ (seed_from_plusarg() * 32'h0100_0193 + 32'h31);
    if (state == 0) state = 1;
    return state;
  endfunction

  // Both set by their declarations, before any initial block runs.
  int seed_arg = seed_from_plusarg();
  int unsigned rng_state = rng_start_state();
  int core_phase, smp_phase, tb_phase;
  int smp_half_a, smp_half_b, tb_half_a, tb_half_b;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    if (range == 0) return 0;
    return rng_state % range;
  endfunction

  initial begin
    core_phase = rnd(CORE_PS);
    smp_phase  = rnd(SMP_PS);
    tb_phase   = rnd(TB_PS);
    // Period offsets: sample +0..7 ps, timebase +0..12 ps (0..6 ps per half).
    smp_half_a = SMP_PS / 2;
    smp_half_b = SMP_PS / 2 + rnd(8);
    tb_half_a  = TB_PS / 2 + rnd(7);
    tb_half_b  = TB_PS / 2 + rnd(7);
    $display("clk_gen: seed %0d phases core %0d smp %0d tb %0d ps, periods %0d/%0d/%0d ps",
             seed_arg, core_phase, smp_phase, tb_phase, CORE_PS, smp_half_a + smp_half_b,
             tb_half_a + tb_half_b);
  end

  initial begin
    o_clk = 1'b0;
    #1;
    #(core_phase);
    forever begin
      #(CORE_PS / 2) o_clk = 1'b1;
      #(CORE_PS / 2) o_clk = 1'b0;
    end
  end

  initial begin
    o_smp_clk = 1'b0;
    #1;
    #(smp_phase);
    forever begin
      #(smp_half_a) o_smp_clk = 1'b1;
      #(smp_half_b) o_smp_clk = 1'b0;
    end
  end

  initial begin
    o_tb_clk = 1'b0;
    #1;
    #(tb_phase);
    forever begin
      #(tb_half_a);
      // Stopped: hold low; after the restart a full low phase precedes the
      // next rising edge (no short pulse at either end).
      while (tb_clk_stop) begin
        wait (!tb_clk_stop);
        #(tb_half_a);
      end
      o_tb_clk = 1'b1;
      #(tb_half_b) o_tb_clk = 1'b0;
    end
  end

  always @(posedge o_clk) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > watchdog_limit) begin
      $display("FAIL watchdog: %0d core cycles without the test finishing", core_cycles);
      $fatal(1, "watchdog");
    end
  end

endmodule
