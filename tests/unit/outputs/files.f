tests/unit/outputs/tb_outputs.sv
