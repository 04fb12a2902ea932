# Tests

Each folder holding tests has a `test.mk` that declares them to the top Makefile:

```make
TESTS += corr_random
corr_random.top     := tb_corr                      # top module of the bench
corr_random.files   := rtl/corr.v ... tests/unit/corr/tb_corr.sv   # RTL, checkers, bench
corr_random.vflags  := -GTEST_W=7                   # extra Verilator build flags (optional)
corr_random.args    := +case=random                 # run-time plusargs (optional)
corr_random.seed    := 11                           # Verilator seed (default 1)
corr_random.pre     := $(PYTHON) ../../tests/...    # command run in build/<test>/ first (optional)
corr_random.post    := $(PYTHON) ../../tests/...    # command run after the simulation (optional)
corr_random.timeout := 300                          # wall-clock seconds (default 600)
```

The SRAM macro models in `tests/models` are always compiled. A test passes when the
simulation exits 0, prints a line beginning `PASS`, prints no line beginning `FAIL`, and its
post step exits 0. Lines beginning `MEASURE` are collected into the `make test` summary.
Every bench has a cycle watchdog that prints `FAIL` and stops.

- `make run-NAME` builds and runs one test in `build/NAME/`.
- `make test` runs them all in parallel and closes with `N passed, N failed`.
- Tests with the same `.top`, `.files` and `.vflags` share one build, the first such test's
  (`build/<first>/obj/`); run them from one make call, so that the build happens once.
- A companion block's tests also go in `BLOCK_TESTS`: they join coverage at the block's
  release. A long run outside `make test` is its own target that runs `make run-...` with
  `TESTS=` set to its tests and ends with `$(call tests_passed,...)`, which fails when one
  of them did not pass.
- `KNOWN_FAIL` in the Makefile lists the tests whose failure is a known issue of the README:
  reported, not fatal.

Folders: `common/` shared bench parts (serial-ADC model), `models/` SRAM macro models,
`unit/<unit>/` unit benches (also the shared `sync_2ff` and `sync_fifo`), `top/` the
top-level benches, `gls/` the gate-level bench (`make gls`), `model/` the NumPy reference
model and stimulus generator, `uart_stream/`, `pdm_rx/`, `quad_enc/`, `dotmatrix/`,
`loran_delay4/` (its unit benches in `loran_delay4/unit/`) the companion blocks' benches and models, `cases/` stimulus the project generates (a folder per
companion block), `fixtures/` files taken from elsewhere.
