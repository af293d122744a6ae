export PLATFORM = asap7

UNIT ?= ffe_slice
BUILD ?= large

syn_dir := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_DIR ?= $(syn_dir)/../rtl
rtl_dir := $(abspath $(RTL_DIR))

# The units take the small build's parameters with BUILD = small. Without it
# they keep their defaults, which are the large build's.
ifeq ($(BUILD),small)
  build_params = BUILD avr_pkg::BUILD_SMALL
else ifneq ($(BUILD),large)
  $(error unknown BUILD $(BUILD), expected large or small)
endif

# units
ifeq ($(UNIT),ffe_slice)
  export DESIGN_NAME = avr_syn_ffe_slice
  unit_list = ffe/ffe.f
  unit_top = $(syn_dir)/avr_syn_ffe_slice.sv
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),mlsd_stage)
  export DESIGN_NAME = avr_syn_mlsd_stage
  unit_list = mlsd/mlsd.f
  unit_top = $(syn_dir)/avr_syn_mlsd_stage.sv
  export VERILOG_TOP_PARAMS = Pair $(MLSD_PAIR)
else ifeq ($(UNIT),mlsd_pair)
  export DESIGN_NAME = avr_mlsd_pair
  unit_list = mlsd/mlsd.f
else ifeq ($(UNIT),mlsd_block)
  export DESIGN_NAME = avr_mlsd_block
  unit_list = mlsd/mlsd.f
  # Resource sharing is skipped for the block. It had not finished after 12
  # minutes on the flat block, nor after 30 with the pair and stage modules kept.
  block_synth_args = -noshare
else ifeq ($(UNIT),chase)
  export DESIGN_NAME = avr_chase
  unit_list = chase/chase.f
  export VERILOG_TOP_PARAMS = TestBits $(CHASE_TEST_BITS) \
    $(if $(CHASE_SOLVED_PATTERNS),SolvedPatterns $(CHASE_SOLVED_PATTERNS))
else ifeq ($(UNIT),cdr)
  export DESIGN_NAME = avr_cdr
  unit_list = cdr/cdr.f
  unit_top = $(rtl_dir)/common/avr_delay_line.sv
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),cdr_slice)
  # the clock recovery at its reduced size, the word's symbols repeating the kept ones
  export DESIGN_NAME = avr_syn_cdr_slice
  unit_list = cdr/cdr.f
  unit_top = $(rtl_dir)/common/avr_delay_line.sv $(syn_dir)/avr_syn_cdr_slice.sv
  export VERILOG_TOP_PARAMS = $(build_params) Kept $(CDR_SLICE_KEPT)
else ifeq ($(UNIT),adapt)
  export DESIGN_NAME = avr_adapt
  unit_list = adapt/adapt.f
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),adapt_slice)
  # the adaptation unit at its reduced size, the first taps only
  export DESIGN_NAME = avr_syn_adapt_slice
  unit_list = adapt/adapt.f
  unit_top = $(syn_dir)/avr_syn_adapt_slice.sv
  export VERILOG_TOP_PARAMS = $(build_params) KeptTaps $(ADAPT_SLICE_TAPS)
else ifeq ($(UNIT),mon)
  export DESIGN_NAME = avr_mon
  unit_list = mon/mon.f
  unit_top = $(rtl_dir)/common/avr_delay_line.sv
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),seq)
  export DESIGN_NAME = avr_seq
  unit_list = seq/seq.f
else ifeq ($(UNIT),timing_corr)
  export DESIGN_NAME = avr_timing_corr
  unit_list = tc/tc.f
  unit_top = $(rtl_dir)/common/avr_delay_line.sv
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),timing_corr_parts)
  # the same unit with every module kept, for the cells of the estimate and the correction
  export DESIGN_NAME = avr_timing_corr
  unit_list = tc/tc.f
  unit_top = $(rtl_dir)/common/avr_delay_line.sv
  export VERILOG_TOP_PARAMS = $(build_params)
  export SYNTH_HIERARCHICAL = 1
else ifeq ($(UNIT),tc_slice)
  # the timing correction at its reduced size, small build
  export DESIGN_NAME = avr_tc_slice
  unit_list = tc/tc.f
  unit_top = $(rtl_dir)/common/avr_delay_line.sv
  export VERILOG_TOP_PARAMS = Blocks $(TC_SLICE_BLOCKS)
else ifeq ($(UNIT),slice_error)
  export DESIGN_NAME = avr_slice_error
  unit_list = tc/tc.f
  export VERILOG_TOP_PARAMS = $(build_params) $(if $(SLICE_ERROR_SYMS),Syms $(SLICE_ERROR_SYMS))
else ifeq ($(UNIT),target)
  export DESIGN_NAME = avr_target
  unit_list = ffe/ffe.f
else ifeq ($(UNIT),skew)
  export DESIGN_NAME = avr_mlsd_skew
  unit_list = mlsd/mlsd.f
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),demap)
  export DESIGN_NAME = avr_demap
  unit_list = demap/demap.f
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),cwlock)
  export DESIGN_NAME = avr_cwlock
  unit_list = cwlock/cwlock.f
  unit_top = $(rtl_dir)/chase/avr_bch_syndrome.sv
  export VERILOG_TOP_PARAMS = $(build_params)
  # at 40 % the first detailed routing pass left 12,102 violations
  export CORE_UTILIZATION = 25
else ifeq ($(UNIT),cwlock_align)
  export DESIGN_NAME = avr_cwlock_align
  unit_list = cwlock/cwlock.f
  unit_top = $(rtl_dir)/chase/avr_bch_syndrome.sv
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),cwlock_hunt)
  export DESIGN_NAME = avr_cwlock_hunt
  unit_list = cwlock/cwlock.f
  unit_top = $(rtl_dir)/chase/avr_bch_syndrome.sv
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),cwlock_fsm)
  export DESIGN_NAME = avr_cwlock_fsm
  unit_list = cwlock/cwlock.f
  unit_top = $(rtl_dir)/chase/avr_bch_syndrome.sv
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),adc_cap)
  export DESIGN_NAME = avr_adc_cap
  unit_list = adc_cap/adc_cap.f
  export VERILOG_TOP_PARAMS = $(build_params)
else ifeq ($(UNIT),adc_cap_slice)
  # the sample capture at its reduced size, every sub-ADC with one symbol each
  export DESIGN_NAME = avr_adc_cap
  unit_list = adc_cap/adc_cap.f
  export VERILOG_TOP_PARAMS = $(build_params) SubAdcs $(ADC_CAP_SLICE_SUB_ADCS) \
    Syms $(ADC_CAP_SLICE_SYMS)
else ifeq ($(UNIT),regs)
  export DESIGN_NAME = avr_regs
  unit_list = regs/regs.f
  export VERILOG_TOP_PARAMS = $(build_params)
  # the die of 40 % utilization is too short for the 889 pins
  export CORE_UTILIZATION = 25
else ifeq ($(UNIT),rxdsp)
  # Whole lane at its default parameters (large build). Every module keeps
  # its own hierarchy, so each unique module is synthesized once.
  export DESIGN_NAME = avr_rxdsp
  unit_list = avr_rxdsp.f
  export SYNTH_HIERARCHICAL = 1
  block_synth_args = -noshare
else ifeq ($(UNIT),rxdsp_small)
  export DESIGN_NAME = avr_rxdsp
  unit_list = avr_rxdsp.f
  export VERILOG_TOP_PARAMS = BUILD avr_pkg::BUILD_SMALL
  export SYNTH_HIERARCHICAL = 1
  block_synth_args = -noshare
else
  $(error unknown UNIT $(UNIT), expected ffe_slice, mlsd_stage, mlsd_pair, mlsd_block, chase, cdr, adapt,
    cdr_slice, adapt_slice, mon, seq, timing_corr, timing_corr_parts, tc_slice, slice_error, target, skew,
    demap, cwlock, cwlock_align, cwlock_hunt, cwlock_fsm, adc_cap, adc_cap_slice, regs, rxdsp or rxdsp_small)
endif

MLSD_PAIR ?= 11
CHASE_TEST_BITS ?= 3
TC_SLICE_BLOCKS ?= 1
CDR_SLICE_KEPT ?= 20
ADC_CAP_SLICE_SUB_ADCS ?= 16
ADC_CAP_SLICE_SYMS ?= 16
ADAPT_SLICE_TAPS ?= 5

export DESIGN_NICKNAME = $(UNIT)

# sources, the unit file list read by slang with -F
export VERILOG_FILES = $(rtl_dir)/pkg/avr_pkg.sv \
                       $(rtl_dir)/chase/avr_bch_pkg.sv \
                       $(unit_top)
export VERILOG_INCLUDE_DIRS = $(rtl_dir)/common
export SYNTH_HDL_FRONTEND = slang
# the word-wide loops unroll past the frontend's default limit of 4,000
export SYNTH_SLANG_ARGS = --unroll-limit=1000000 -F $(rtl_dir)/$(unit_list)
export SDC_FILE = $(syn_dir)/avr_units.sdc

# synthesis
export SYNTH_ARGS = -noabc $(block_synth_args)
export ADDER_MAP_FILE =
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# layout
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20
export HOLD_SLACK_MARGIN ?= 20
