# Build, lint and test entry points of the sfu block

include tools/tools.mk

RTL_F := rtl/sfu.f
BUILD := build
JOBS ?= $(shell nproc)

# shipped build and the builds of the top-level sweep, which lint and
# elaboration cover
BUILDS := default n256 n256_c2 n256_c3 n256_c5 n256_c8 n512 n512_c4
PARAMS_default :=
PARAMS_n256 := FFT_N=256 CTRL_COUNT=1 ACC_WIDTH=16
PARAMS_n256_c2 := FFT_N=256 CTRL_COUNT=2 ACC_WIDTH=18
PARAMS_n256_c3 := FFT_N=256 CTRL_COUNT=3 ACC_WIDTH=20
PARAMS_n256_c5 := FFT_N=256 CTRL_COUNT=5 ACC_WIDTH=16
PARAMS_n256_c8 := FFT_N=256 CTRL_COUNT=8 ACC_WIDTH=18
PARAMS_n512 := FFT_N=512
PARAMS_n512_c4 := FFT_N=512 CTRL_COUNT=4 ACC_WIDTH=18

# angle-of-arrival block: the default build and its swept sizes, and the
# build that needs eight multipliers, which elaboration must refuse with
# every error naming that reason
AOA_F := rtl/aoa.f
AOA_BUILDS := default n256_w16 n256_w32 n512_w16 n512_w32 n512_w64 n1024_w16 n1024_w64
AOA_PARAMS_default :=
AOA_PARAMS_n256_w16 := FFT_N=256 WINDOW=16
AOA_PARAMS_n256_w32 := FFT_N=256 WINDOW=32
AOA_PARAMS_n512_w16 := FFT_N=512 WINDOW=16
AOA_PARAMS_n512_w32 := FFT_N=512 WINDOW=32
AOA_PARAMS_n512_w64 := FFT_N=512 WINDOW=64
AOA_PARAMS_n1024_w16 := FFT_N=1024 WINDOW=16
AOA_PARAMS_n1024_w64 := FFT_N=1024 WINDOW=64
AOA_REFUSED_PARAMS := FFT_N=256 WINDOW=64
AOA_REFUSED_REASON := too_many_multipliers

TEST_STEPS := --step regs='python3 dv/scripts/check_regs.py' --step models='$(MAKE) -s -C dv/models/test' \
  --step aoa-models='$(MAKE) -s -C dv/aoa/models/test'
CHECK_STEPS := --step lint='$(MAKE) -s lint' --step elab='$(MAKE) -s elab' $(TEST_STEPS) \
  --step formal='$(MAKE) -s formal' --step mutants='$(MAKE) -s mutants' \
  --step coverage='$(MAKE) -s coverage'

.PHONY: all check accuracy accuracy-aoa accuracy-aoa-two-path coverage coverage-aoa formal mutants lint lint-verilator lint-slang \
  lint-aoa test test-unit test-top test-aoa elab elab-aoa elab-aoa-refused synth synth-top pnr pnr-top equiv equiv-routed gl-exchange \
  gl-reset synth-aoa pnr-aoa equiv-aoa equiv-aoa-routed gl-aoa gl-aoa-reset clean

all: lint elab test

lint: lint-verilator lint-slang lint-aoa

define verilator_one
	verilator --lint-only -Wall --top-module sfu_top rtl/lint/waivers.vlt -f $(RTL_F) $(addprefix -G,$(PARAMS_$(1)))

endef

define slang_one
	slang --quiet --top sfu_top -f $(RTL_F) $(addprefix -G,$(PARAMS_$(1)))

endef

lint-verilator:
	$(foreach b,$(BUILDS),$(call verilator_one,$(b)))

lint-slang:
	$(foreach b,$(BUILDS),$(call slang_one,$(b)))

define aoa_lint_one
	verilator --lint-only -Wall --top-module sfu_aoa rtl/lint/waivers.vlt -f $(AOA_F) $(addprefix -G,$(AOA_PARAMS_$(1)))
	slang --quiet --top sfu_aoa -f $(AOA_F) $(addprefix -G,$(AOA_PARAMS_$(1)))

endef

lint-aoa:
	$(foreach b,$(AOA_BUILDS),$(call aoa_lint_one,$(b)))

check:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group unit --group top --group aoa $(CHECK_STEPS)

test:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group unit --group top --group aoa $(TEST_STEPS)

test-unit:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group unit

test-top:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group top

# the angle-of-arrival block's top-level runs
test-aoa:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group aoa

# the range-accuracy target: 1,000 exchanges over ten seeds in parallel
accuracy:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group accuracy
	python3 dv/scripts/accuracy.py --build $(BUILD)/regress

# The angle-of-arrival block's angle error over 1,000 frames in ten runs, against its target
# on the line of sight and reported alone on the two-path channel. The figures are pooled
# even when a run fails, and the pooling then fails too.
accuracy-aoa:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group accuracy_aoa; \
	python3 dv/scripts/accuracy_aoa.py --build $(BUILD)/regress --group accuracy_aoa --frames 1000 --target 2.0

accuracy-aoa-two-path:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group accuracy_aoa_two_path; \
	python3 dv/scripts/accuracy_aoa.py --build $(BUILD)/regress --group accuracy_aoa_two_path --frames 1000

formal:
	bash dv/formal/run.sh

# line and branch coverage of rtl/ in a second simulator
coverage:
	python3 dv/scripts/coverage.py --jobs $(JOBS)

# the angle-of-arrival block's share of it alone
coverage-aoa:
	python3 dv/scripts/coverage.py --block aoa --jobs $(JOBS)

# the deliberate test bugs of dv/mutants/mutants.tsv, each on a copy of the tree
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS)

define elab_one
	$(ELAB) $(RTL_F) sfu_top $(PARAMS_$(1))

endef

elab: elab-aoa elab-aoa-refused
	$(foreach b,$(BUILDS),$(call elab_one,$(b)))

define aoa_elab_one
	$(ELAB) $(AOA_F) sfu_aoa $(AOA_PARAMS_$(1))

endef

elab-aoa:
	$(foreach b,$(AOA_BUILDS),$(call aoa_elab_one,$(b)))

elab-aoa-refused:
	$(ELAB_REFUSED) $(AOA_F) sfu_aoa $(AOA_REFUSED_REASON) $(AOA_REFUSED_PARAMS)

# Synthesis and layout take both blocks. Each block runs every step even when
# the other fails, and the target fails when either does.
synth:
	@status=0; \
	$(MAKE) synth-top || status=1; \
	$(MAKE) synth-aoa || status=1; \
	exit $$status

pnr:
	@status=0; \
	$(MAKE) pnr-top || { status=1; echo "pnr: sfu_top failed"; }; \
	$(MAKE) pnr-aoa || { status=1; echo "pnr: sfu_aoa failed"; }; \
	exit $$status

synth-top:
	$(SYNTH) $(BUILD)/synth

$(BUILD)/synth/sfu_top.v: $(shell cat $(RTL_F) $(filter %.f,$(shell cat $(RTL_F))) 2>/dev/null | grep -v '^[+-]') syn/sfu_top.sdc
	SYNTH_ESTIMATE=warn SYNTH_UNITS=0 $(SYNTH) $(BUILD)/synth

# layout at both corners, its figures, the routed netlist against the RTL, and
# the gate-level runs on the synthesized and the routed netlist
PNR_DIR = $(BUILD)/pnr
PNR_RESULTS = $(PNR_DIR)/results/asap7/sfu_top/base
LAID_OUT = $(PNR_RESULTS)/1_2_yosys.v
ROUTED = $(PNR_RESULTS)/6_final.v
UNIT_INSTANCES := u_fe,u_acq,u_fft,u_fpd,u_tsu,u_rng,u_trk,u_host

pnr-top:
	SYNTH_ESTIMATE=warn SYNTH_UNITS=0 $(SYNTH) $(BUILD)/synth
	$(PNR_FLOW) $(BUILD)/synth/sfu_top.v $(PNR_DIR)
	python3 syn/pnr_report.py $(PNR_DIR) --macros 37 --units $(UNIT_INSTANCES)
	$(MAKE) equiv-routed
	$(MAKE) gl-exchange gl-reset
	$(MAKE) gl-exchange gl-reset GL_NETLIST=$(ROUTED) GL_DIR=$(BUILD)/gl-routed

equiv: $(BUILD)/synth/sfu_top.v
	$(EQUIV) $(BUILD)/synth/sfu_top.v $(BUILD)/synth/stages $(BUILD)/equiv/synth

# The netlist that layout started from against the RTL, then the routed
# netlist against that one, register by register.
equiv-routed:
	$(EQUIV) $(LAID_OUT) $(BUILD)/synth/stages $(BUILD)/equiv/synth
	$(EQUIV) --layout $(LAID_OUT) $(ROUTED) $(BUILD)/equiv/routed

# gate-level runs on the kit's cell models, of the synthesized netlist unless
# GL_NETLIST names another
GL_DIR = $(BUILD)/gl
GL_NETLIST ?= $(BUILD)/synth/sfu_top.v
GL_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GL_MACROS = rtl/common/macro_models/fakeregfile_64x64.v rtl/common/macro_models/fakeram7_256x256.v

# The testbench probes nets inside sfu_top, so the netlist runs beside an RTL
# twin under its own module name and dv/gl/sfu_top.sv stands in for both.
gl-exchange: $(GL_NETLIST)
	mkdir -p $(GL_DIR)
	sed 's/^module sfu_top\b/module sfu_top_gates/' $(GL_NETLIST) > $(GL_DIR)/sfu_top_gates.v
	sed 's/^module sfu_top\b/module sfu_top_rtl/' rtl/sfu_top.v > $(GL_DIR)/sfu_top_rtl.v
	$(SIM) $(GL_DIR)/exchange tb 3 dv/gl/tb_gl.f $(GL_DIR)/sfu_top_rtl.v $(GL_DIR)/sfu_top_gates.v \
	  $(GL_MACROS) $(GL_CELLS) $(GL_SIM_ARGS) dv/models/sfu_models.c +TEST=exchange_basic

gl-reset: $(GL_NETLIST)
	$(SIM) $(GL_DIR)/reset tb_reset 1 $(GL_NETLIST) $(GL_MACROS) $(GL_CELLS) $(GL_SIM_ARGS) dv/gl/tb_reset.f

# angle-of-arrival block at its default sizes, through the same scripts
AOA_UNITS := sfu_aoa_fe sfu_aoa_acq sfu_aoa_taps sfu_aoa_xprod sfu_aoa_angle sfu_aoa_host
AOA_SYNTH = $(BUILD)/synth-aoa
AOA_NETLIST = $(AOA_SYNTH)/sfu_aoa.v
AOA_PNR_DIR = $(BUILD)/pnr-aoa
AOA_LAID_OUT = $(AOA_PNR_DIR)/results/asap7/sfu_aoa/base/1_2_yosys.v
AOA_ROUTED = $(AOA_PNR_DIR)/results/asap7/sfu_aoa/base/6_final.v
AOA_UNIT_INSTANCES := u_fe,u_acq,u_taps,u_xprod,u_angle,u_host
AOA_GL_NETLIST ?= $(AOA_NETLIST)


synth-aoa:
	$(SYNTH) $(AOA_SYNTH) sfu_aoa $(AOA_F) $(AOA_UNITS)

$(AOA_NETLIST): $(shell grep -v '^[+-]' $(AOA_F)) syn/sfu_aoa.sdc
	SYNTH_ESTIMATE=warn SYNTH_UNITS=0 $(SYNTH) $(AOA_SYNTH) sfu_aoa $(AOA_F)

pnr-aoa:
	SYNTH_ESTIMATE=warn SYNTH_UNITS=0 $(SYNTH) $(AOA_SYNTH) sfu_aoa $(AOA_F)
	$(PNR_FLOW) $(AOA_NETLIST) $(AOA_PNR_DIR) syn/aoa_config.mk
	python3 syn/pnr_report.py $(AOA_PNR_DIR) --design sfu_aoa --macros 0 --units $(AOA_UNIT_INSTANCES)
	$(MAKE) equiv-aoa-routed
	$(MAKE) gl-aoa gl-aoa-reset
	$(MAKE) gl-aoa gl-aoa-reset AOA_GL_NETLIST=$(AOA_ROUTED) GL_DIR=$(BUILD)/gl-routed

equiv-aoa: $(AOA_NETLIST)
	$(EQUIV) $(AOA_NETLIST) $(AOA_SYNTH)/stages $(BUILD)/equiv-aoa/synth sfu_aoa $(AOA_F)

equiv-aoa-routed:
	$(EQUIV) $(AOA_LAID_OUT) $(AOA_SYNTH)/stages $(BUILD)/equiv-aoa/synth sfu_aoa $(AOA_F)
	$(EQUIV) --layout $(AOA_LAID_OUT) $(AOA_ROUTED) $(BUILD)/equiv-aoa/routed sfu_aoa

# One line-of-sight frame on the netlist beside an RTL twin of the top, which
# dv/gl/sfu_aoa.sv compares on every port. The twin takes the units from the
# block's own list.
gl-aoa: $(AOA_GL_NETLIST)
	mkdir -p $(GL_DIR)
	sed 's/^module sfu_aoa\b/module sfu_aoa_gates/' $(AOA_GL_NETLIST) > $(GL_DIR)/sfu_aoa_gates.v
	sed 's/^module sfu_aoa\b/module sfu_aoa_rtl/' rtl/aoa/sfu_aoa.v > $(GL_DIR)/sfu_aoa_rtl.v
	grep -v '^rtl/aoa/sfu_aoa\.v$$' $(AOA_F) > $(GL_DIR)/aoa_units.f
	$(SIM) $(GL_DIR)/aoa tb_aoa 7 dv/gl/tb_aoa_gl.f $(GL_DIR)/aoa_units.f $(GL_DIR)/sfu_aoa_rtl.v \
	  $(GL_DIR)/sfu_aoa_gates.v $(GL_CELLS) $(GL_SIM_ARGS) dv/models/sfu_models.c dv/aoa/models/sfu_aoa_ref.c \
	  FFT_N=1024 WINDOW=32 +TEST=aoa_los +FRAMES=1

gl-aoa-reset: $(AOA_GL_NETLIST)
	$(SIM) $(GL_DIR)/aoa-reset tb_aoa_reset 1 $(AOA_GL_NETLIST) $(GL_CELLS) $(GL_SIM_ARGS) dv/gl/tb_aoa_reset.f

clean:
	rm -rf $(BUILD)
