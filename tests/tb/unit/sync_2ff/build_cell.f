--top-module tb_sync_2ff
rtl/puf_sync_2ff.sv
tests/tb/unit/sync_2ff/tb_sync_2ff.sv
