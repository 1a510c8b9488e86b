tests/unit/sense/tb_sense.sv
