# sync_2ff unit test: two clocks of latency, and 0 out during reset and for the two clocks
# after its release, across hard resets in operation.
TESTS += sync_2ff_unit
sync_2ff_unit.top     := tb_sync_2ff
sync_2ff_unit.files   := rtl/sync_2ff.v tests/unit/sync_2ff/tb_sync_2ff.sv
sync_2ff_unit.seed    := 401
sync_2ff_unit.timeout := 120
