tests/unit/axil_slave/tb_axil_slave.sv
