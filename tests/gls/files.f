tests/gls/fakeram7_256x32_model.sv
tests/bfm/tb_clk_gen.sv
tests/gls/tb_gls_reset.sv
