// fv_domain_reset: formal environment model of one domain's internal reset
// as feed_rst_sync delivers it: a flop of its own domain, asserted at power-on
// and at any later time, and long enough for the far side of a crossing.

module fv_domain_reset #(
    // Shortest internal reset of the specification, in own cycles: the
    // timebase's SYNC_STAGES + RST_HOLD_TB (the other domains hold longer).
    parameter int OWN_MIN = feed_pkg::SYNC_STAGES + feed_pkg::RST_HOLD_TB,
    // That reset lasts at least 160 ns, eight cycles of the slowest clock, so
    // the far domain has at least eight edges after the first own edge in
    // reset (the edge at which this domain's flops take their reset value).
    parameter int FAR_MIN = 8
) (
    input  logic i_clk,
    input  logic i_far_clk,
    input  logic i_rst_req_n,
    output logic o_rst_n
);

  localparam int OWN_W = $clog2(OWN_MIN + 1);
  localparam int FAR_W = $clog2(FAR_MIN + 1);
  localparam logic [OWN_W-1:0] OWN_END = OWN_W'(OWN_MIN);
  localparam logic [FAR_W-1:0] FAR_END = FAR_W'(FAR_MIN);

  // rst_n_r is the domain reset. epoch_r toggles at the first own edge of
  // each reset; the far side copies it on its first edge after that and then
  // counts its edges, so a count left from an earlier reset never releases a
  // new one. Environment state only, started by initial values.
  logic             rst_n_r;
  logic [OWN_W-1:0] own_cnt_r;
  logic             epoch_r;
  logic             far_epoch_r;
  logic [FAR_W-1:0] far_cnt_r;
  logic             release_ok;

  // Power-on reset: every domain starts in reset (a domain that was never
  // reset is outside the specification).
  initial rst_n_r = 1'b0;
  initial own_cnt_r = '0;
  initial epoch_r = 1'b0;
  initial far_epoch_r = 1'b0;
  initial far_cnt_r = '0;

  // The internal reset is a flop of its own domain (the output of
  // feed_rst_sync), so it changes only on an edge of i_clk.
  always @(posedge i_clk) begin
    rst_n_r <= i_rst_req_n;
    if (rst_n_r) begin
      own_cnt_r <= '0;
    end else if (own_cnt_r != OWN_END) begin
      own_cnt_r <= own_cnt_r + 1'b1;
    end
    if (!rst_n_r && (own_cnt_r == '0)) begin
      epoch_r <= !epoch_r;
    end
  end

  always @(posedge i_far_clk) begin
    if (!rst_n_r) begin
      if (far_epoch_r != epoch_r) begin
        far_epoch_r <= epoch_r;
        far_cnt_r   <= FAR_W'(1);
      end else if (far_cnt_r != FAR_END) begin
        far_cnt_r <= far_cnt_r + 1'b1;
      end
    end
  end

  assign release_ok = (own_cnt_r == OWN_END) && (far_epoch_r == epoch_r) && (far_cnt_r == FAR_END);

  // Reset length: a reset may assert at any time, and is released only after
  // OWN_MIN own edges and FAR_MIN far edges as above.
  always @* begin
    if (!rst_n_r && !release_ok) begin
      assume (!i_rst_req_n);
    end
  end

  assign o_rst_n = rst_n_r;

endmodule
