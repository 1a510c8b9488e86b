tests/unit/sync/tb_sync_clk_gen.sv
tests/unit/sync/tb_rst_gen.sv
tests/unit/timebase/tb_timebase_model.sv
tests/unit/timebase/tb_timebase.sv
