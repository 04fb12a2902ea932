# Tests added to close surviving mutants (tests/mutants): written from the specification.
TESTS += sync_2ff_unit
sync_2ff_unit.top     := tb_sync_2ff
sync_2ff_unit.files   := rtl/sync_2ff.v tests/unit/mutants/tb_sync_2ff.sv
sync_2ff_unit.seed    := 401
sync_2ff_unit.timeout := 120
