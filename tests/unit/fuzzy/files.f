tests/unit/fuzzy/tb_fuzzy.sv
