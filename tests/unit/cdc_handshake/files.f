tests/unit/sync/tb_sync_clk_gen.sv
tests/unit/sync/tb_rst_gen.sv
tests/unit/cdc_handshake/tb_hs_pair.sv
tests/unit/cdc_handshake/tb_cdc_handshake.sv
