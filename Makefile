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

TEST_STEPS := --step regs='python3 dv/scripts/check_regs.py' --step models='$(MAKE) -s -C dv/models/test'
CHECK_STEPS := --step lint='$(MAKE) -s lint' --step elab='$(MAKE) -s elab' $(TEST_STEPS) \
  --step formal='$(MAKE) -s formal' --step mutants='$(MAKE) -s mutants' \
  --step coverage='$(MAKE) -s coverage'

.PHONY: all check accuracy coverage formal mutants lint lint-verilator lint-slang test test-unit test-top elab synth clean

all: lint elab test

lint: lint-verilator lint-slang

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

check:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group unit --group top $(CHECK_STEPS)

test:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group unit --group top $(TEST_STEPS)

test-unit:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group unit

test-top:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group top

# the range-accuracy target: 1,000 exchanges over ten seeds in parallel
accuracy:
	python3 dv/scripts/regress.py --list dv/tests.txt --build $(BUILD)/regress --sim $(SIM) --jobs $(JOBS) --group accuracy
	python3 dv/scripts/accuracy.py --build $(BUILD)/regress

formal:
	bash dv/formal/run.sh

# line and branch coverage of rtl/ in a second simulator
coverage:
	python3 dv/scripts/coverage.py --jobs $(JOBS)

# the deliberate test bugs of dv/mutants/mutants.tsv, each on a copy of the tree
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS)

define elab_one
	$(ELAB) $(RTL_F) sfu_top $(PARAMS_$(1))

endef

elab:
	$(foreach b,$(BUILDS),$(call elab_one,$(b)))

synth:
	$(SYNTH) $(BUILD)/synth

clean:
	rm -rf $(BUILD)
