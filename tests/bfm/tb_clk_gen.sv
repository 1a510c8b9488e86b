// Clock generator for the feed_ctrl top-level testbenches: core 400 MHz,
// sample 100 MHz, timebase 50 MHz, each with a random start phase; the sample
// and timebase periods carry a small seed-dependent offset (< 0.1 %) so that
// the phase between the domains sweeps during a run. Holds the cycle
// watchdog that ends a hung test with FAIL.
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
  int seed_arg;
  int unsigned rng_state;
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
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    rng_state = 32'hC2B2_AE35 ^ (seed_arg * 32'h0100_0193 + 32'h31);
    if (rng_state == 0) rng_state = 1;
    core_phase = rnd(CORE_PS);
    smp_phase  = rnd(SMP_PS);
    tb_phase   = rnd(TB_PS);
    // Period offsets: sample +0..7 ps, timebase +0..13 ps (split over halves).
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
      #(tb_half_a) o_tb_clk = 1'b1;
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
