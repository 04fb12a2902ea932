# gls: gate-level simulation of the netlist that `make synth` writes, in Icarus Verilog, with
# the IHP SG13G2 standard-cell models and the project's SRAM macro models, started from X.
# Outside the per-landing checks: it needs the flow's synthesis. GLS_NETLIST names another
# netlist; GLS_CASE another directed top-level case (its first measurement is run).
GLS_NETLIST ?= $(BUILD)/pnr/results/ihp-sg13g2/$(TOP)/base/1_2_yosys.v
GLS_CASE    ?= top_impulse
GLS_CELLS    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_DIR      = $(BUILD)/gls
GLS_TIMEOUT ?= 3600

.PHONY: gls
gls:
	@command -v iverilog > /dev/null && command -v vvp > /dev/null \
	  || { echo "FAIL gls: Icarus Verilog (iverilog, vvp) is not on PATH"; exit 1; }
	@major=$$(iverilog -V 2>&1 | sed -n 's/^Icarus Verilog version \([0-9]*\)\..*/\1/p'); \
	  [ -n "$$major" ] && [ "$$major" -ge 13 ] \
	  || { echo "FAIL gls: Icarus Verilog 13 or later needed, found: $$(iverilog -V 2>&1 | head -1)"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "FAIL gls: PDK_ROOT is not set"; exit 1; }
	@test -f $(GLS_CELLS)/sg13g2_stdcell.v && test -f $(GLS_CELLS)/sg13g2_udp.v \
	  || { echo "FAIL gls: no standard-cell models in $(GLS_CELLS)"; exit 1; }
	@test -f $(GLS_NETLIST) \
	  || { echo "FAIL gls: no netlist $(GLS_NETLIST) (run make synth, or set GLS_NETLIST)"; exit 1; }
	@mkdir -p $(GLS_DIR) && rm -f $(GLS_DIR)/result
	$(PYTHON) tests/model/loran_model.py tests/cases/$(GLS_CASE).plan \
	  --wave tests/cases/$(GLS_CASE).hex --out $(GLS_DIR)/expected.txt > $(GLS_DIR)/model.log 2>&1 \
	  || { tail -20 $(GLS_DIR)/model.log; echo "FAIL gls: reference model"; exit 1; }
	iverilog -g2012 -gno-specify -Irtl -s tb_gls -o $(GLS_DIR)/tb_gls.vvp tests/gls/tb_gls.v \
	  tests/gls/gls_adc_model.v $(GLS_NETLIST) $(GLS_CELLS)/sg13g2_udp.v \
	  $(GLS_CELLS)/sg13g2_stdcell.v $(MODEL_FILES) > $(GLS_DIR)/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GLS_DIR)/build.log | tail -40; echo "FAIL gls: build"; exit 1; }
	@cd $(GLS_DIR) && { \
	  ok=1; \
	  timeout $(GLS_TIMEOUT) vvp -n tb_gls.vvp +plan=expected.txt \
	    +wave=$(abspath tests/cases/$(GLS_CASE).hex) > sim.log 2>&1 || { rc=$$?; ok=0; \
	    [ $$rc = 124 ] && echo "FAIL gls: timed out after $(GLS_TIMEOUT) s" >> sim.log; }; \
	  grep -q '^PASS' sim.log || ok=0; \
	  ! grep -q -E '^(FAIL|ERROR)' sim.log || ok=0; \
	  grep -E '^(PASS|FAIL|ERROR|MEASURE|case)' sim.log | head -60; \
	  if [ $$ok = 1 ]; then echo PASS > result; else echo FAIL > result; fi; \
	  echo "$$(cat result) gls ($(GLS_CASE), netlist $(GLS_NETLIST))"; \
	  [ $$ok = 1 ]; \
	}
