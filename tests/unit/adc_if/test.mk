# adc_if unit tests: timebase, frame, conversion, errors and resets (LEAD_BITS 4, 2 and 7)
ADC_IF_FILES := rtl/sync_2ff.v rtl/adc_if.v checkers/adc_if_chk.sv checkers/adc_if_bind.sv \
                tests/common/adc_serial_model.sv tests/unit/adc_if/tb_adc_if.sv

TESTS += adc_if_basic
adc_if_basic.top     := tb_adc_if
adc_if_basic.files   := $(ADC_IF_FILES)
adc_if_basic.args    := +case=basic
adc_if_basic.seed    := 101
adc_if_basic.timeout := 120

TESTS += adc_if_errors
adc_if_errors.top     := tb_adc_if
adc_if_errors.files   := $(ADC_IF_FILES)
adc_if_errors.args    := +case=errors
adc_if_errors.seed    := 102
adc_if_errors.timeout := 120

TESTS += adc_if_lead2
adc_if_lead2.top     := tb_adc_if
adc_if_lead2.files   := $(ADC_IF_FILES)
adc_if_lead2.vflags  := -GLEAD_BITS=2
adc_if_lead2.args    := +case=all
adc_if_lead2.seed    := 103
adc_if_lead2.timeout := 120

TESTS += adc_if_lead7
adc_if_lead7.top     := tb_adc_if
adc_if_lead7.files   := $(ADC_IF_FILES)
adc_if_lead7.vflags  := -GLEAD_BITS=7
adc_if_lead7.args    := +case=all
adc_if_lead7.seed    := 104
adc_if_lead7.timeout := 120
