// fv_cdc_fifo: formal harness of feed_cdc_fifo at its shipped depth. Two
// free-running asynchronous clocks (multiclock), resets from fv_domain_reset,
// free stream inputs; the primitive's own assertions plus the checks below.

module fv_cdc_fifo #(
    // The pointer and flush logic does not depend on the beat width.
    parameter int WIDTH = 2,
    parameter int DEPTH = feed_pkg::FIFO_DEPTH
) (
    input logic             i_wr_clk,
    input logic             i_rd_clk,
    input logic             i_wr_rst_req_n,
    input logic             i_rd_rst_req_n,
    input logic             i_wr_valid,
    input logic [WIDTH-1:0] i_wr_data,
    input logic             i_rd_ready
);

  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_ready;
  logic             wr_resumed;
  logic             wr_resumed_nxt;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;

  fv_domain_reset u_wr_reset (
      .i_clk      (i_wr_clk),
      .i_far_clk  (i_rd_clk),
      .i_rst_req_n(i_wr_rst_req_n),
      .o_rst_n    (wr_rst_n)
  );

  fv_domain_reset u_rd_reset (
      .i_clk      (i_rd_clk),
      .i_far_clk  (i_wr_clk),
      .i_rst_req_n(i_rd_rst_req_n),
      .o_rst_n    (rd_rst_n)
  );

  // i_wr_valid, i_wr_data and i_rd_ready are unconstrained: the producer may
  // offer a beat and the consumer may stall in any cycle.
  feed_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_wr_clk        (i_wr_clk),
      .i_wr_rst_n      (wr_rst_n),
      .i_wr_valid      (i_wr_valid),
      .o_wr_ready      (wr_ready),
      .i_wr_data       (i_wr_data),
      .o_wr_resumed    (wr_resumed),
      .o_wr_resumed_nxt(wr_resumed_nxt),
      .i_rd_clk        (i_rd_clk),
      .i_rd_rst_n      (rd_rst_n),
      .o_rd_valid      (rd_valid),
      .i_rd_ready      (i_rd_ready),
      .o_rd_data       (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Write side cleared while flushing (the read side checks this itself)
  // ---------------------------------------------------------------------------
  always @(posedge i_wr_clk) begin
    if (u_dut.wr_on && u_dut.wr_flush) begin
      assert ((u_dut.wr_bin_nxt == '0) && (u_dut.wr_far_gray_nxt == '0) && !u_dut.wr_push);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability (cover run): the FIFO fills and drains, and beats pass after
  // a reset in operation of either side.
  // ---------------------------------------------------------------------------
  logic wr_was_up_r;
  logic rd_was_up_r;
  logic wr_rerst_r;
  logic rd_rerst_r;

  initial wr_was_up_r = 1'b0;
  initial rd_was_up_r = 1'b0;
  initial wr_rerst_r = 1'b0;
  initial rd_rerst_r = 1'b0;

  always @(posedge i_wr_clk) begin
    wr_was_up_r <= wr_was_up_r || wr_rst_n;
    if (wr_was_up_r && !wr_rst_n) begin
      wr_rerst_r <= 1'b1;
    end
    cover (u_dut.wr_on && u_dut.wr_full_now);
  end

  always @(posedge i_rd_clk) begin
    rd_was_up_r <= rd_was_up_r || rd_rst_n;
    if (rd_was_up_r && !rd_rst_n) begin
      rd_rerst_r <= 1'b1;
    end
    cover (u_dut.rd_on && rd_valid && i_rd_ready);
    cover (u_dut.rd_on && rd_valid && i_rd_ready && wr_rerst_r);
    cover (u_dut.rd_on && rd_valid && i_rd_ready && rd_rerst_r);
  end

endmodule
