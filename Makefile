BUILD ?= build
CC ?= gcc
CFLAGS ?= -O2 -Wall -Wextra
PYTHON ?= python3
SEED ?= 1

include tools/tools.mk

RTL_F := rtl/tcr.f
SIM_F := rtl/tcr_sim.f
RETRY_SIM_F := rtl/tcr_retry_sim.f
SERVO_F := rtl/tcr_servo.f
MODEL_C := $(filter-out %_selftest.c %_check.c,$(wildcard dv/model/*.c))

FORMAL_JOBS ?= 3

.PHONY: all lint test elab synth synth-retry synth-servo pnr pnr-channel pnr-retry pnr-servo lec lec-retry lec-servo gate-level gate-level-retry gate-level-servo servo-target servo-pes mutants coverage formal formal-run model-test unit-test top-test ber ber-rtl sync-target retry-gain retry-gain-model rs-vectors zone-cases field-end-marks tail-detection interp-table clean

all: lint test elab

# LINT
lint:
	verilator --lint-only -Wall --top-module tcr_top rtl/tcr_lint.vlt -f $(SIM_F)
	slang --top tcr_top -f $(SIM_F)
	verilator --lint-only -Wall --top-module tcr_retry_top rtl/tcr_lint.vlt -f $(RETRY_SIM_F)
	slang --top tcr_retry_top -f $(RETRY_SIM_F)
	verilator --lint-only -Wall --top-module tcr_servo_top rtl/tcr_lint.vlt -f $(SERVO_F)
	slang --top tcr_servo_top -f $(SERVO_F)

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab $(BUILD)/elab-retry $(BUILD)/elab-servo
	$(ELAB_CMD)
	$(ELAB_RETRY_CMD)
	$(ELAB_SERVO_CMD)

# SYNTHESIS
synth: synth-retry synth-servo
	mkdir -p $(BUILD)/synth
	$(SYNTH_CMD)
	cat $(BUILD)/synth/units.txt

synth-retry:
	mkdir -p $(BUILD)/synth-retry
	$(SYNTH_RETRY_CMD)
	cat $(BUILD)/synth-retry/units.txt

synth-servo:
	mkdir -p $(BUILD)/synth-servo
	$(SYNTH_SERVO_CMD)
	cat $(BUILD)/synth-servo/units.txt

# LAYOUT
# Every run starts from a clean folder, because the flow keeps results of
# earlier netlists that make would not redo. The two blocks have their own
# folders, so pnr-channel and pnr-retry can run at once as separate make
# calls. Run them without -j, under which the flow stopped with no rule for
# its floorplan SDC.
PNR_DIR       := $(BUILD)/pnr
PNR_RETRY_DIR := $(BUILD)/pnr-retry
PNR_SERVO_DIR := $(BUILD)/pnr-servo
NUM_CORES     ?= $(shell nproc)

# $(call layout,CONFIG,NETLIST,WORK_HOME)
define layout
rm -rf $(3)
mkdir -p $(3)
$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/$(1) WORK_HOME=$(abspath $(3)) \
  SYNTH_NETLIST_FILES=$(abspath $(2)) NUM_CORES=$(NUM_CORES) finish
$(PYTHON) scripts/pnr_report.py $(3)
endef

pnr: pnr-channel pnr-retry pnr-servo

pnr-channel: synth
	$(call layout,syn/config.mk,$(BUILD)/synth/tcr_top.v,$(PNR_DIR))

pnr-retry: synth-retry
	$(call layout,syn/retry/config.mk,$(BUILD)/synth-retry/tcr_retry_top.v,$(PNR_RETRY_DIR))

pnr-servo: synth-servo
	$(call layout,syn/servo/config.mk,$(BUILD)/synth-servo/tcr_servo_top.v,$(PNR_SERVO_DIR))

# EQUIVALENCE
# Needs the routed netlists of make pnr and the synthesis stages of the same RTL.
lec: lec-retry lec-servo
	$(EQ_CMD)

lec-retry:
	$(EQ_RETRY_CMD)

lec-servo:
	$(EQ_SERVO_CMD)

# GATE-LEVEL SIMULATION
# The synthesized netlists run one top-level test each from X. The unit
# checkers are left out because they bind to RTL internals. A gate-level
# checker requires every control output to be known from the end of reset.
GATE_DIR   := $(BUILD)/gate
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_RETRY_TEST := rt1
GATE_SERVO_TEST := track_train

gate-level: gate-level-retry gate-level-servo synth
	mkdir -p $(GATE_DIR)
	$(SIM) $(SIM_OPTS) $(SIM_GATE_OPTS) $(GATE_CELLS) $(BUILD)/synth/tcr_top.v -f dv/gl.f \
	  $(MODEL_C) --top tb +TEST=single_sector +SEED=1 > $(GATE_DIR)/single_sector.log 2>&1 \
	  || (tail -20 $(GATE_DIR)/single_sector.log; exit 1)
	! grep -q "^tcr_twin: " $(GATE_DIR)/single_sector.log
	grep "^TEST single_sector SEED 1 PASSED" $(GATE_DIR)/single_sector.log

gate-level-retry: synth-retry
	mkdir -p $(GATE_DIR)
	$(SIM) $(SIM_OPTS) $(SIM_GATE_OPTS) $(GATE_CELLS) $(BUILD)/synth-retry/tcr_retry_top.v \
	  -f dv/gl_retry.f $(MODEL_C) --top tb_retry +TEST=$(GATE_RETRY_TEST) +SEED=1 \
	  > $(GATE_DIR)/retry_$(GATE_RETRY_TEST).log 2>&1 \
	  || (tail -20 $(GATE_DIR)/retry_$(GATE_RETRY_TEST).log; exit 1)
	! grep -q "^tcr_twin: " $(GATE_DIR)/retry_$(GATE_RETRY_TEST).log
	grep "^TEST $(GATE_RETRY_TEST) SEED 1 PASSED" $(GATE_DIR)/retry_$(GATE_RETRY_TEST).log

gate-level-servo: synth-servo
	mkdir -p $(GATE_DIR)
	$(SIM) $(SIM_OPTS) $(SIM_GATE_OPTS) $(GATE_CELLS) $(BUILD)/synth-servo/tcr_servo_top.v \
	  -f dv/gl_servo.f $(MODEL_C) --top tb_servo +TEST=$(GATE_SERVO_TEST) +SEED=1 \
	  > $(GATE_DIR)/servo_$(GATE_SERVO_TEST).log 2>&1 \
	  || (tail -20 $(GATE_DIR)/servo_$(GATE_SERVO_TEST).log; exit 1)
	grep "^TEST $(GATE_SERVO_TEST) SEED 1 PASSED" $(GATE_DIR)/servo_$(GATE_SERVO_TEST).log

# TESTS
test: model-test unit-test top-test

model-test:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS) -Idv/model -Isw -o $(BUILD)/model/chan_selftest dv/model/tcr_chan_selftest.c $(MODEL_C) -lm
	$(BUILD)/model/chan_selftest
	$(CC) $(CFLAGS) -Idv/model -Isw -o $(BUILD)/model/twin_selftest dv/model/tcr_twin_selftest.c $(MODEL_C) -lm
	$(BUILD)/model/twin_selftest
	$(CC) $(CFLAGS) -Idv/model -Isw -o $(BUILD)/model/rs_check dv/model/tcr_rs_check.c $(MODEL_C) -lm
	$(BUILD)/model/rs_check dv/tests/cases/rs_vectors.txt
	$(CC) $(CFLAGS) -Idv/model -Isw -o $(BUILD)/model/retry_selftest dv/model/tcr_retry_selftest.c $(MODEL_C) -lm
	$(BUILD)/model/retry_selftest
	$(CC) $(CFLAGS) -Idv/model -Isw -o $(BUILD)/model/servo_chan_selftest dv/model/tcr_servo_chan_selftest.c $(MODEL_C) -lm
	$(BUILD)/model/servo_chan_selftest
	$(CC) $(CFLAGS) -Idv/model -Isw -o $(BUILD)/model/servo_twin_selftest dv/model/tcr_servo_twin_selftest.c $(MODEL_C) -lm
	$(BUILD)/model/servo_twin_selftest

# Detector BER of the bit-exact chain against the floating-point receiver
ber:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS) -DTCR_BER_MAIN -Idv/model -Isw -o $(BUILD)/model/ber $(MODEL_C) -lm
	$(BUILD)/model/ber dv/tests/cases/zone_d20.hex

# Detector BER of the design, probed at the detector, at SNR points around
# 1e-3 and against the floating-point receiver of the ber program
BER_RTL_POINTS ?= 2350 2400 2450 2500
BER_RTL_SECTORS ?= 24

ber-rtl:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS) -DTCR_BER_MAIN -Idv/model -Isw -o $(BUILD)/model/ber $(MODEL_C) -lm
	BUILD=$(BUILD) $(PYTHON) scripts/ber_rtl.py --model $(BUILD)/model/ber --jobs 2 \
	  --sectors $(BER_RTL_SECTORS) $(BER_RTL_POINTS)

# Sync target: 2,000 preambles through the twin at the SNR of BER 1e-3
sync-target:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS) -DTCR_SYNC_TARGET_MAIN -Idv/model -Isw -o $(BUILD)/model/sync_target $(MODEL_C) -lm
	$(BUILD)/model/sync_target dv/tests/cases/zone_d20.hex profile

# Sector failure rate of the channel and of the retry decoder's candidate
# tables, at SNR points (centi-dB) where the channel fails some sectors
RETRY_GAIN_SECTORS ?= 2000
RETRY_GAIN_JOBS ?= 8
RETRY_GAIN_POINTS ?= 2320 2330 2340 2350 2360

# Sector failure rate of the channel and of the retry decoder on the same
# sectors read through the channel model, and the worst decode cycles seen, on
# the design at three SNRs below the channel's BER 1e-3 point (centi-dB)
RETRY_GAIN_SNRS ?= 2330 2340 2350
RETRY_GAIN_RTL_SECTORS ?= 100

retry-gain:
	printf '%s\n' $(RETRY_GAIN_SNRS) | xargs -P 3 -I{} \
	  scripts/run_test.sh -b retry retry_gain 1 +SNR={} +SECTORS=$(RETRY_GAIN_RTL_SECTORS)
	grep -h "^RETRY GAIN" $(BUILD)/sim/retry/retry_gain.1.SNR-*.log

# Servo target: SAM at the exact bit over 2,000 wedges through the twin, at
# the SNR of biphase BER 1e-3 computed in the same run
servo-target:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS) -DTCR_SERVO_TARGET_MAIN -Idv/model -Isw -o $(BUILD)/model/servo_target $(MODEL_C) -lm
	$(BUILD)/model/servo_target

# PES of the design against the off-track position, beside the
# floating-point model's
servo-pes:
	scripts/run_test.sh -b servo servo_pes 1
	grep -h "^SERVO PES" $(BUILD)/sim/servo/servo_pes.1.log

retry-gain-model:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS) -DTCR_RETRY_GAIN_MAIN -Idv/model -Isw -o $(BUILD)/model/retry_gain $(MODEL_C) -lm
	$(BUILD)/model/retry_gain $(RETRY_GAIN_SECTORS) $(RETRY_GAIN_JOBS) $(RETRY_GAIN_POINTS)

unit-test:
	BUILD=$(BUILD) scripts/run_unit.sh

top-test:
	BUILD=$(BUILD) scripts/run_tests.sh dv/tests.list
	BUILD=$(BUILD) scripts/run_tests.sh -b retry
	BUILD=$(BUILD) scripts/run_tests.sh -b sys
	BUILD=$(BUILD) scripts/run_tests.sh -b servo

# COVERAGE
# Line, branch and cover point figures from Verilator over every passing test
# and the unit testbenches.
JOBS ?= $(shell nproc)

coverage:
	$(PYTHON) scripts/coverage.py --build $(BUILD) --jobs $(JOBS)

# MUTANTS
mutants:
	BUILD=$(BUILD) $(PYTHON) scripts/mutants.py run --table dv/mutants.tsv

# FORMAL
# Every proof in formal/ runs in its own folder, FORMAL_JOBS at a time, with
# M18 and M49 of the mutant table proved equivalent alongside. A short TMPDIR
# keeps ABC from hanging when TERM is unset.
FORMAL_DIR = $(abspath $(BUILD))/formal
FORMAL_RUNS = $(basename $(notdir $(wildcard formal/*.sby))) mutant-M18 mutant-M49

formal:
	mkdir -p $(FORMAL_DIR)
	printf '%s\n' $(FORMAL_RUNS) | TMPDIR=/tmp xargs -P $(FORMAL_JOBS) -I{} \
	  $(MAKE) -s --no-print-directory formal-run NAME={}
	@echo "$(words $(FORMAL_RUNS)) passed, 0 failed"

formal-run:
	@start=$$(date +%s); \
	case $(NAME) in \
	  mutant-*) cmd="$(PYTHON) formal/tcr_mutant_equiv.py --build $(FORMAL_DIR)/mutants $(NAME:mutant-%=%)" ;; \
	  *) cmd="sby -f -d $(FORMAL_DIR)/$(NAME) $(NAME).sby" ;; \
	esac; \
	if (cd $(if $(filter mutant-%,$(NAME)),.,formal) && $$cmd) >$(FORMAL_DIR)/$(NAME).log 2>&1; then \
	  echo "PASS $(NAME) ($$(($$(date +%s) - start)) s)"; \
	else \
	  echo "FAIL $(NAME) ($$(($$(date +%s) - start)) s), see $(FORMAL_DIR)/$(NAME).log"; exit 1; \
	fi

# GENERATED FILES
rs-vectors:
	$(PYTHON) -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install -q galois==0.4.11
	$(BUILD)/venv/bin/python scripts/gen_rs_vectors.py

zone-cases:
	$(PYTHON) scripts/gen_zone_cases.py --name d20 --density 2.0 --omega 1.005
	$(PYTHON) scripts/gen_zone_cases.py --name d24 --density 2.4 --omega 1.005

field-end-marks:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS) -Idv/model -Isw -o $(BUILD)/model/gen_field_end_marks scripts/gen_field_end_marks.c $(MODEL_C) -lm
	$(BUILD)/model/gen_field_end_marks > dv/tests/cases/field_end_marks.txt

tail-detection:
	mkdir -p $(BUILD)/model
	$(CC) $(CFLAGS) -Idv/model -Isw -o $(BUILD)/model/gen_tail_detection scripts/gen_tail_detection.c $(MODEL_C) -lm
	$(BUILD)/model/gen_tail_detection > dv/tests/cases/tail_detection.txt

interp-table:
	$(PYTHON) scripts/gen_interp_table.py
	verible-verilog-format --inplace rtl/tcr_interp_pkg.sv

clean:
	rm -rf $(BUILD)
