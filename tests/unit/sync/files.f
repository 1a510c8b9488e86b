tests/unit/sync/tb_sync_clk_gen.sv
tests/unit/sync/tb_rst_gen.sv
tests/unit/sync/tb_rst_mon.sv
tests/unit/sync/tb_sync_bit_chk.sv
tests/unit/sync/tb_sync.sv
