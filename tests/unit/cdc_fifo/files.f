tests/unit/sync/tb_sync_clk_gen.sv
tests/unit/sync/tb_rst_gen.sv
tests/unit/cdc_fifo/tb_fifo_pair.sv
tests/unit/cdc_fifo/tb_cdc_fifo.sv
