# uart_stream tests: one bench (host model on the UART pins, source model on the master port,
# packet reference model and decoder), one case per test, all checkers bound. Packet tests
# use a short record (REC_PAIRS 64, two blocks); the throughput test dumps the full record.
US_BENCH_FILES := $(call block_rtl,uart_stream) $(call block_chk,uart_stream) \
                  tests/uart_stream/us_host_model.sv tests/uart_stream/us_src_model.sv \
                  tests/uart_stream/tb_uart_stream.sv
US_BENCH_DEPS  := tests/uart_stream/tb_uart_stream_cases.svh tests/uart_stream/tb_us_race_cases.svh \
                  tests/uart_stream/tb_us_reset1_cases.svh tests/uart_stream/tb_us_gap_cases.svh

# name, case, seed, extra Verilator flags, timeout
define US_TEST
TESTS += $(1)
BLOCK_TESTS += $(1)
$(1).top     := tb_uart_stream
$(1).files   := $$(US_BENCH_FILES)
$(1).vflags  := -Irtl/uart_stream -Itests/uart_stream --unroll-count 4 $(4)
$(1).args    := +case=$(2)
$(1).seed    := $(3)
$(1).timeout := $(5)
$$(BUILD)/$(1)/obj/Vtb_uart_stream: $$(US_BENCH_DEPS)
endef

$(eval $(call US_TEST,us_regs,regs,7,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_baud,baud,8,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_line,line,9,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_rx_errors,rx_errors,10,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_fifo,fifo,11,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_fifo_deep,fifo,12,-GREC_PAIRS=64 -GTX_DEPTH=32 -GRX_DEPTH=64,120))
$(eval $(call US_TEST,us_flow,flow,13,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_master,master,14,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_errors,errors,15,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_cmd,cmd,16,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_starts,starts,17,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_resets,resets,18,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_throughput,throughput,19,,180))
$(eval $(call US_TEST,us_random,random +iterations=40,20,-GREC_PAIRS=64,180))
# A source-register write set up around the clock a request is taken, per request source.
$(eval $(call US_TEST,us_race_ctrl,race_ctrl,24,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_race_host,race_host,25,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_race_edge,race_edge,26,-GREC_PAIRS=64,120))
$(eval $(call US_TEST,us_race_level,race_level,27,-GREC_PAIRS=64,120))
# Hard resets one clock long: in operation (a character on the line, a packet, a host
# command, a source transfer, each at three drawn clocks) and out of the random initial state.
$(eval $(call US_TEST,us_reset1,reset1,28,-GREC_PAIRS=64,240))
$(eval $(call US_TEST,us_reset1_first,reset1_first +first_reset=1,29,-GREC_PAIRS=64,120))
# Host command gap limit written while a frame waits: below, at and above the count reached,
# clock by clock (us_gap_lower), and at random times in random frames and pauses; a drop met
# by CMD_EN = 0 or a soft reset from two clocks before its tick to three after (us_gap_held).
$(eval $(call US_TEST,us_gap_lower,gap_lower,30,-GREC_PAIRS=64,150))
$(eval $(call US_TEST,us_gap_random,gap_random,31,-GREC_PAIRS=64,180))
$(eval $(call US_TEST,us_gap_held,gap_held,32,-GREC_PAIRS=64,150))

# Outside `make test`: CMD_COUNT saturation (65 540 characters) and a long random seed.
US_LONG_TESTS := us_cmd_saturate us_random_long
define US_LONG_TEST
$(1).top     := tb_uart_stream
$(1).files   := $$(US_BENCH_FILES)
$(1).vflags  := -Irtl/uart_stream -Itests/uart_stream --unroll-count 4 $(4)
$(1).args    := +case=$(2)
$(1).seed    := $(3)
$(1).timeout := $(5)
$$(BUILD)/$(1)/obj/Vtb_uart_stream: $$(US_BENCH_DEPS)
endef
$(eval $(call US_LONG_TEST,us_cmd_saturate,cmd_saturate,21,-GREC_PAIRS=64,1200))
$(eval $(call US_LONG_TEST,us_random_long,random +iterations=1500,22,-GREC_PAIRS=64,3600))
.PHONY: us-long
us-long:
	$(MAKE) run-us_cmd_saturate run-us_random_long TESTS="$(US_LONG_TESTS)" BUILD=$(BUILD)
	$(call tests_passed,$(US_LONG_TESTS))

# System test: loran_delay measures the generated impulse pair of tests/cases/uart_stream,
# uart_stream dumps its record and result, the host model decodes them and the bench compares
# them with the reference model's values (pre step). Shortest legal sample period, 3.125 Mbaud.
TESTS += us_system
BLOCK_TESTS += us_system
us_system.top     := tb_us_system
us_system.files   := $(sort $(RTL_FILES) $(call block_rtl,uart_stream)) \
                     $(sort $(CHECKER_FILES) $(call block_chk,uart_stream)) \
                     tests/common/adc_serial_model.sv tests/uart_stream/us_host_model.sv \
                     tests/uart_stream/tb_us_system.sv
us_system.vflags  := -Irtl/uart_stream -GSAMPLE_DIV=768
us_system.pre     := $(PYTHON) ../../tests/model/loran_model.py \
                     ../../tests/cases/uart_stream/us_system.plan \
                     --wave ../../tests/cases/uart_stream/us_system.hex --out expected.txt
us_system.args    := +plan=expected.txt +wave=../../tests/cases/uart_stream/us_system.hex
us_system.seed    := 23
us_system.timeout := 300
