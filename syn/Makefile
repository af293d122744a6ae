# block synthesis and pre-placement timing of the units on ASAP7
ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME must point at the OpenROAD flow scripts)
endif

syn_dir := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
root_dir := $(abspath $(syn_dir)/..)
RTL_DIR ?= $(root_dir)/rtl
override RTL_DIR := $(abspath $(RTL_DIR))
rtl_dir := $(RTL_DIR)

SYN_BUILD ?= $(root_dir)/build/syn
override SYN_BUILD := $(abspath $(SYN_BUILD))

# temporary files of Yosys and ABC
SYN_TMP ?= $(SYN_BUILD)/tmp

# at most three cores, the machine is shared with simulation builds
NUM_CORES ?= $(shell n=$$(nproc); echo $$(( n < 3 ? n : 3 )))
MLSD_PAIR ?= 11
CHASE_TEST_BITS ?= 3
CHASE_SOLVED_PATTERNS ?=
BUILD ?= large
TC_SLICE_BLOCKS ?= 1
CDR_SLICE_KEPT ?= 20
ADC_CAP_SLICE_SUB_ADCS ?= 16
ADC_CAP_SLICE_SYMS ?= 16
ADAPT_SLICE_TAPS ?= 5

UNITS := ffe_slice mlsd_stage mlsd_pair mlsd_block chase cdr adapt mon seq timing_corr tc_slice regs

# units with a target of their own outside synth-units
OTHER_UNITS := adc_cap cdr_slice adc_cap_slice adapt_slice

# layout units of the small build, in run order
PNR_UNITS := seq ffe_slice mlsd_stage mlsd_pair regs demap cwlock cdr_slice adc_cap_slice adapt_slice \
             mon tc_slice chase target skew slice_error
PNR_BUILD ?= $(root_dir)/build/pnr
override PNR_BUILD := $(abspath $(PNR_BUILD))
PNR_CHASE_TEST_BITS ?= 3
# two of the eight patterns solved, to stay under 40,000 cells
PNR_CHASE_SOLVED_PATTERNS ?= 2
PNR_SLICE_ERROR_SYMS ?= 40

# unit sources
ffe_slice_src := $(wildcard $(rtl_dir)/ffe/*.sv) $(syn_dir)/avr_syn_ffe_slice.sv
mlsd_stage_src := $(wildcard $(rtl_dir)/mlsd/*.sv) $(syn_dir)/avr_syn_mlsd_stage.sv
mlsd_pair_src := $(wildcard $(rtl_dir)/mlsd/*.sv)
mlsd_block_src := $(wildcard $(rtl_dir)/mlsd/*.sv)
chase_src := $(wildcard $(rtl_dir)/chase/*.sv)
cdr_src := $(wildcard $(rtl_dir)/cdr/*.sv)
cdr_slice_src := $(cdr_src) $(syn_dir)/avr_syn_cdr_slice.sv
adapt_src := $(wildcard $(rtl_dir)/adapt/*.sv)
adapt_slice_src := $(adapt_src) $(syn_dir)/avr_syn_adapt_slice.sv
adc_cap_src := $(wildcard $(rtl_dir)/adc_cap/*.sv)
adc_cap_slice_src := $(adc_cap_src)
mon_src := $(wildcard $(rtl_dir)/mon/*.sv)
seq_src := $(wildcard $(rtl_dir)/seq/*.sv)
timing_corr_src := $(wildcard $(rtl_dir)/tc/*.sv)
timing_corr_parts_src := $(timing_corr_src)
tc_slice_src := $(timing_corr_src)
regs_src := $(wildcard $(rtl_dir)/regs/*.sv)
rxdsp_src := $(shell find $(rtl_dir) -name '*.sv' -o -name '*.svh' -o -name '*.f')
common_src := $(syn_dir)/dedup_rtlil.py $(rtl_dir)/pkg/avr_pkg.sv $(rtl_dir)/chase/avr_bch_pkg.sv \
              $(wildcard $(rtl_dir)/common/*) $(syn_dir)/config.mk $(syn_dir)/avr_units.sdc

# flow call
flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(syn_dir)/config.mk \
  WORK_HOME=$(SYN_BUILD) RTL_DIR=$(RTL_DIR) NUM_CORES=$(NUM_CORES) MLSD_PAIR=$(MLSD_PAIR) \
  CHASE_TEST_BITS=$(CHASE_TEST_BITS) CHASE_SOLVED_PATTERNS=$(CHASE_SOLVED_PATTERNS) BUILD=$(BUILD) \
  TC_SLICE_BLOCKS=$(TC_SLICE_BLOCKS) CDR_SLICE_KEPT=$(CDR_SLICE_KEPT) \
  ADC_CAP_SLICE_SUB_ADCS=$(ADC_CAP_SLICE_SUB_ADCS) ADC_CAP_SLICE_SYMS=$(ADC_CAP_SLICE_SYMS) \
  ADAPT_SLICE_TAPS=$(ADAPT_SLICE_TAPS) UNIT=$(1)

reports = $(SYN_BUILD)/reports/asap7/$(1)/base
results = $(SYN_BUILD)/results/asap7/$(1)/base

.PHONY: synth synth-small synth-units $(addprefix synth-,$(UNITS) $(OTHER_UNITS)) synth-timing_corr_parts synth-summary \
  synth-window FORCE pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-layout-,$(PNR_UNITS)) \
  $(addprefix pnr-netlist-,$(PNR_UNITS))
.NOTPARALLEL:
.SECONDEXPANSION:
.PRECIOUS: $(SYN_BUILD)/stamps/%.synth $(SYN_BUILD)/stamps/%.params

synth-units: $(addprefix synth-,$(UNITS))
	@$(MAKE) --no-print-directory -f $(syn_dir)/Makefile synth-summary

$(foreach unit,$(UNITS) $(OTHER_UNITS),$(eval synth-$(unit): $(call reports,$(unit))/pre_place_summary.txt))

# parameters of the last run, rewritten only when they change
mlsd_stage_params := MLSD_PAIR=$(MLSD_PAIR)
chase_params := CHASE_TEST_BITS=$(CHASE_TEST_BITS) CHASE_SOLVED_PATTERNS=$(CHASE_SOLVED_PATTERNS)
timing_corr_params := BUILD=$(BUILD)
timing_corr_parts_params := BUILD=$(BUILD)
tc_slice_params := TC_SLICE_BLOCKS=$(TC_SLICE_BLOCKS)
cdr_slice_params := BUILD=$(BUILD) CDR_SLICE_KEPT=$(CDR_SLICE_KEPT)
adc_cap_params := BUILD=$(BUILD)
adc_cap_slice_params := BUILD=$(BUILD) ADC_CAP_SLICE_SUB_ADCS=$(ADC_CAP_SLICE_SUB_ADCS) \
  ADC_CAP_SLICE_SYMS=$(ADC_CAP_SLICE_SYMS)
adapt_slice_params := BUILD=$(BUILD) ADAPT_SLICE_TAPS=$(ADAPT_SLICE_TAPS)
unit_params = $($*_params) RTL_DIR=$(RTL_DIR)

$(SYN_BUILD)/stamps/%.params: FORCE
	@mkdir -p $(@D)
	@echo "$(unit_params)" | cmp -s - $@ || echo "$(unit_params)" > $@

# Synthesis stops at the netlist. Nothing here reads the flow's database, and
# writing it passed 16 GB of memory on the large build.
$(SYN_BUILD)/stamps/%.synth: $(SYN_BUILD)/stamps/%.params $$($$*_src) $(common_src)
	$(call flow,$*) clean_synth
	mkdir -p $(SYN_TMP)
	TMPDIR=$(SYN_TMP) $(call flow,$*) do-yosys-canonicalize
	$(if $(filter rxdsp rxdsp_small,$*),python3 $(syn_dir)/dedup_rtlil.py $(call results,$*)/1_1_yosys_canonicalize.rtlil)
	TMPDIR=$(SYN_TMP) $(call flow,$*) $(call results,$*)/1_2_yosys.v
	cp $< $@

# slow-corner timing of the netlist
$(SYN_BUILD)/reports/asap7/%/base/pre_place_summary.txt: $(SYN_BUILD)/stamps/%.synth \
    $(syn_dir)/pre_place_sta.tcl $(syn_dir)/sta_setup.tcl $(syn_dir)/avr_units.sdc
	STA_LIB_FILES="$$($(call flow,$*) --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	STA_NETLIST=$(call results,$*)/1_2_yosys.v \
	STA_TOP="$$($(call flow,$*) --no-print-directory print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')" \
	STA_SDC=$(syn_dir)/avr_units.sdc \
	STA_REPORT=$(call reports,$*)/pre_place_timing.rpt \
	STA_SUMMARY=$@.tmp \
	STA_GROUPS=$(call reports,$*)/pre_place_groups.txt \
	sta -no_init -no_splash -exit $(syn_dir)/pre_place_sta.tcl
	echo "params $$(cat $(SYN_BUILD)/stamps/$*.synth)" >> $@.tmp
	mv $@.tmp $@

# mapped cells on the worst path into each end point of PATH_ENDS, from the last synthesis
synth-paths-%: $(call reports,%)/pre_place_summary.txt $(syn_dir)/path_depth.tcl
	@STA_LIB_FILES="$$($(call flow,$*) --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	STA_NETLIST=$(call results,$*)/1_2_yosys.v \
	STA_TOP="$$($(call flow,$*) --no-print-directory print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')" \
	STA_SDC=$(syn_dir)/avr_units.sdc \
	STA_ENDS="$(PATH_ENDS)" \
	sta -no_init -no_splash -exit $(syn_dir)/path_depth.tcl | grep ' cells '

# whole builds, hierarchy kept, one table per unit
synth: $(call reports,rxdsp)/whole_summary.txt
	@cat $<

synth-small: $(call reports,rxdsp_small)/whole_summary.txt
	@cat $<

# the timing correction by part, estimate per block and correction
synth-timing_corr_parts: $(call reports,timing_corr_parts)/whole_summary.txt
	@cat $<

rxdsp_small_src := $(rxdsp_src)

$(SYN_BUILD)/reports/asap7/%/base/whole_summary.txt: $(SYN_BUILD)/stamps/%.synth \
    $(syn_dir)/unit_sta.tcl $(syn_dir)/sta_setup.tcl $(syn_dir)/whole_report.py $(syn_dir)/avr_units.sdc
	STA_LIB_FILES="$$($(call flow,$*) --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	STA_SDC=$(syn_dir)/avr_units.sdc \
	python3 $(syn_dir)/whole_report.py $(call reports,$*)/synth_stat.txt \
	  $(call results,$*)/1_2_yosys.v \
	  "$$($(call flow,$*) --no-print-directory print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')" \
	  $(call reports,$*)/unit_timing > $@.tmp
	echo "params $$(cat $(SYN_BUILD)/stamps/$*.synth)" >> $@.tmp
	mv $@.tmp $@

# register window of the adaptation unit across the register block, from both unit netlists
synth-window: $(call reports,adapt)/window_summary.txt
	@cat $<

$(call reports,adapt)/window_summary.txt: $(call reports,adapt)/pre_place_summary.txt \
    $(call reports,regs)/pre_place_summary.txt $(syn_dir)/window_sta.tcl $(syn_dir)/avr_units.sdc
	STA_LIB_FILES="$$($(call flow,adapt) --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	STA_REGS_NETLIST=$(call results,regs)/1_2_yosys.v \
	STA_ADAPT_NETLIST=$(call results,adapt)/1_2_yosys.v \
	STA_SDC=$(syn_dir)/avr_units.sdc \
	STA_SUMMARY=$@.tmp \
	sta -no_init -no_splash -exit $(syn_dir)/window_sta.tcl
	mv $@.tmp $@

# one line per unit
synth-summary:
	@for unit in $(UNITS); do \
	  dir=$(SYN_BUILD)/reports/asap7/$$unit/base; \
	  [ -f $$dir/pre_place_summary.txt ] || { echo "$$unit: not run"; continue; }; \
	  cells=$$(sed -n 's/^ *\([0-9][0-9]*\) .* cells$$/\1/p' $$dir/synth_stat.txt | tail -1); \
	  area=$$(sed -n 's/^ *Chip area for .*: *//p' $$dir/synth_stat.txt | tail -1); \
	  echo "$$unit: cells $$cells, area $$area um2, $$(tr '\n' ' ' < $$dir/pre_place_summary.txt)"; \
	done

# layout of the small build, one unit at a time
pnr_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(syn_dir)/config.mk \
  WORK_HOME=$(PNR_BUILD) RTL_DIR=$(RTL_DIR) NUM_CORES=$(NUM_CORES) BUILD=small \
  MLSD_PAIR=$(MLSD_PAIR) CHASE_TEST_BITS=$(PNR_CHASE_TEST_BITS) \
  CHASE_SOLVED_PATTERNS=$(PNR_CHASE_SOLVED_PATTERNS) TC_SLICE_BLOCKS=$(TC_SLICE_BLOCKS) \
  SLICE_ERROR_SYMS=$(PNR_SLICE_ERROR_SYMS) CDR_SLICE_KEPT=$(CDR_SLICE_KEPT) \
  ADC_CAP_SLICE_SUB_ADCS=$(ADC_CAP_SLICE_SUB_ADCS) ADC_CAP_SLICE_SYMS=$(ADC_CAP_SLICE_SYMS) \
  ADAPT_SLICE_TAPS=$(ADAPT_SLICE_TAPS) UNIT=$(1)

# A unit that fails in the flow does not stop the others, and the table then
# marks it as stopped.
pnr:
	-$(MAKE) --no-print-directory -k -f $(syn_dir)/Makefile $(addprefix pnr-layout-,$(PNR_UNITS))
	python3 $(syn_dir)/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

pnr-report:
	python3 $(syn_dir)/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

$(foreach unit,$(PNR_UNITS),$(eval pnr-$(unit): pnr-layout-$(unit) ; \
  python3 $(syn_dir)/pnr_report.py $(PNR_BUILD) $(unit)))

define pnr_layout
pnr-layout-$(1):
	mkdir -p $(SYN_TMP)
	TMPDIR=$(SYN_TMP) $(call pnr_flow,$(1)) $(PNR_BUILD)/logs/asap7/$(1)/base/6_report.log
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_layout,$(unit))))

# the routed netlist in Icarus from unknown flop states through reset
define pnr_netlist
pnr-netlist-$(1):
	python3 $(syn_dir)/netlist_check.py $(PNR_BUILD)/results/asap7/$(1)/base/6_final.v \
	  "$$$$($(call pnr_flow,$(1)) --no-print-directory print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')" \
	  --flow-home $(FLOW_HOME)
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_netlist,$(unit))))

FORCE:
