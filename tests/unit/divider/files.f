tests/unit/divider/tb_divider.sv
