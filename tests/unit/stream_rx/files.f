tests/unit/stream_rx/tb_stream_rx.sv
