tests/unit/scheduler/tb_scheduler.sv
