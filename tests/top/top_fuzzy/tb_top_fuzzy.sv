// Top-level test: temperature (channel 0) and oxygen (channel 1) codes
// streamed over AXI4-Stream, the feed percentage in use read over AXI4-Lite
// and compared with the model's tests/cases/top_fuzzy.txt (default settings
// but IIR_SHIFT = 0, SAFE_FEED 18204); each input's published value is also
// checked against the sensing chapter's scaling.
`timescale 1ps / 1ps

module tb_top_fuzzy;
  `include "tb_top_common.svh"

  localparam int MAX_POINTS = 4096;
  int tcode[MAX_POINTS];
  int ocode[MAX_POINTS];
  int fpexp[MAX_POINTS];
  int n_points = 0;
  int n_run = 0;
  int max_err = 0;
  int n_bad = 0;
  int n_safe_points = 0;
  int n_fired_points = 0;
  int n_value_checks = 0;

  // Default calibration (sensing chapter): rail 16/4079, oxygen LOOP_MIN 620.
  function automatic bit code_clean(input int inp, input int code);
    if (code <= 16 || code >= 4079) return 0;
    if (inp == 1 && code < 620) return 0;
    return 1;
  endfunction

  // value = sat16(((code * GAIN) >>> 12) + OFFSET), IIR_SHIFT = 0.
  function automatic int scaled(input int inp, input int code);
    longint prod, lin;
    if (inp == 0) prod = longint'(code) * 26880;
    else prod = longint'(code) * 3379;
    lin = (prod >>> 12) + ((inp == 0) ? -11520 : -512);
    if (lin > 32767) lin = 32767;
    if (lin < -32768) lin = -32768;
    return int'(lin);
  endfunction

  task automatic load_points();
    int fd, r, a, b, c;
    string line;
    fd = $fopen("tests/cases/top_fuzzy.txt", "r");
    if (fd == 0) fail("cannot open tests/cases/top_fuzzy.txt (the model's vectors)");
    while (!$feof(
        fd
    )) begin
      line = "";
      r = $fgets(line, fd);
      if (r > 0) begin
        begin  // comment lines start with # and do not scan as numbers
          r = $sscanf(line, "%d %d %d", a, b, c);
          if (r == 3) begin
            if (n_points >= MAX_POINTS) fail("too many points in top_fuzzy.txt");
            tcode[n_points] = a;
            ocode[n_points] = b;
            fpexp[n_points] = c;
            n_points++;
          end
        end
      end
    end
    $fclose(fd);
    if (n_points < 1000) fail($sformatf("top_fuzzy.txt holds %0d points, need >= 1000", n_points));
  endtask

  task automatic send_pair(input int tc, input int oc, input int n);
    for (int k = 0; k < n; k++) begin
      u_axis.send_retry(3'd0, 16'(tc));
      u_axis.send_retry(3'd1, 16'(oc));
    end
  endtask

  // Wait until the last update has reached the fuzzy engine and no
  // inference is running or pending: two STATUS/INFER_CNT reads in a row
  // with FZ_BUSY = 0 and the same count, at least one inference since c0.
  task automatic settle(input logic [31:0] c0);
    logic [31:0] st1, st2, c1, c2;
    int n;
    wait_ns(200);
    n = 0;
    forever begin
      rd(REG_STATUS, st1);
      rd(REG_INFER_CNT, c1);
      rd(REG_STATUS, st2);
      rd(REG_INFER_CNT, c2);
      if (!st1[ST_FZ_BUSY] && !st2[ST_FZ_BUSY] && c1 == c2 && c2 != c0) break;
      n++;
      if (n > 2000) fail("inference did not settle (FZ_BUSY / INFER_CNT)");
    end
  endtask

  initial begin
    int npts;
    bit prev_clean;
    logic [31:0] st, fp, res, sv0, sv1, c0;
    u_clk.watchdog_limit = 40_000_000;
    load_points();
    // Every point of the file in both simulators (at least 1000).
    npts = n_points;
    power_on_reset();
    u_axis.max_gap = 1;
    // IIR_SHIFT = 0 on both inputs, RECOVER kept at 16.
    wr(sense_addr(0, SENSE_FILTER), 32'h0000_1000);
    wr(sense_addr(1, SENSE_FILTER), 32'h0000_1000);
    // 20 clean samples of each input so both are healthy.
    send_pair(2000, 1500, 20);
    wait_ns(300);
    rd(REG_STATUS, st);
    if (!st[ST_T_HEALTHY] || !st[ST_O_HEALTHY])
      fail($sformatf("inputs not healthy after 20 clean samples: STATUS 0x%08h", st));
    prev_clean = 1;
    for (int p = 0; p < npts; p++) begin
      bit clean;
      int n, err, got;
      clean = code_clean(0, tcode[p]) && code_clean(1, ocode[p]);
      n = (clean && prev_clean) ? 3 : 20;
      rd(REG_INFER_CNT, c0);
      send_pair(tcode[p], ocode[p], n);
      settle(c0);
      rd(REG_FP_IN_USE, fp);
      rd(REG_FZ_RESULT, res);
      rd(REG_SENSE_VALUE, sv0);
      rd(REG_SENSE_VALUE + 4, sv1);
      got = int'(fp[15:0]);
      err = got - fpexp[p];
      if (err < 0) err = -err;
      if (err > max_err) max_err = err;
      if (err > 1) begin
        n_bad++;
        if (n_bad <= 10)
          $display(
              "mismatch point %0d: tcode %0d ocode %0d: FP_IN_USE 0x%05h (%0d), model %0d, FZ_RESULT 0x%05h",
              p,
              tcode[p],
              ocode[p],
              fp,
              got,
              fpexp[p],
              res
          );
      end
      // Published values (IIR_SHIFT = 0: the scaled median, which is the code).
      check_eq({15'd0, sv0[16], sv0[15:0]}, {
               15'd0, 1'(code_clean(0, tcode[p])), 16'(scaled(0, tcode[p]))}, $sformatf(
               "SENSE_VALUE[0] point %0d code %0d", p, tcode[p]));
      check_eq({15'd0, sv1[16], sv1[15:0]}, {
               15'd0, 1'(code_clean(1, ocode[p])), 16'(scaled(1, ocode[p]))}, $sformatf(
               "SENSE_VALUE[1] point %0d code %0d", p, ocode[p]));
      n_value_checks += 2;
      // FP in use = SAFE_FEED unless both healthy and the inference fired.
      if (!clean) begin
        check(fp[16] == 1'b1, $sformatf("point %0d unhealthy input but FP_IN_USE.safe = 0", p));
        check(fp[15:0] == 16'd18204, $sformatf("point %0d unhealthy input, FP_IN_USE 0x%05h", p, fp
              ));
      end else begin
        check(fp[16] == !(res[17] && res[16]), $sformatf(
              "point %0d: FP_IN_USE.safe %0d vs FZ_RESULT valid %0d fired %0d",
              p,
              fp[16],
              res[17],
              res[16]
              ));
        check(fp[16] == safe_active_out, $sformatf(
              "point %0d: o_safe_active %0d vs FP_IN_USE.safe", p, safe_active_out));
      end
      if (fp[16]) n_safe_points++;
      else n_fired_points++;
      prev_clean = clean;
      n_run++;
    end
    $display(
        "top_fuzzy: points=%0d of %0d in the file (%0d fired, %0d SAFE_FEED), value checks %0d, mismatches>1LSB=%0d",
        n_run, n_points, n_fired_points, n_safe_points, n_value_checks, n_bad);
    $display("FIGURE fuzzy_max_err_lsb=%0d target=1 points=%0d", max_err, n_run);
    $display("cover: fired_points=%0d safe_feed_points=%0d", n_fired_points, n_safe_points);
    if (n_run < 1000) fail($sformatf("only %0d points run, the plan needs at least 1000", n_run));
    if (n_fired_points == 0) fail("cover: no point used the inference result");
    if (max_err > 1) fail($sformatf("fuzzy_max_err_lsb=%0d above the target of 1 LSB", max_err));
    $display("PASS tb_top_fuzzy (seed %0d, %0d checks)", seed, n_checks);
    $finish;
  end
endmodule
