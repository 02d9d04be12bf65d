# Commands of the team's simulator and synthesis tool. The Makefile uses only
# the variables defined here, so a change of tools stays inside this folder.

# SIMULATION
SIM      ?= poppy sim
SIM_OPTS ?= --cache $(BUILD)/sim-cache
SIM_RAND  = --two-state=random:$(1) --two-state-module tcr_top

# ELABORATION CHECK
# Latches, combinational loops, undriven and multiply driven nets are refused.
ELAB_CMD = gatesyn lint --top tcr_top --rules chip --no-latches \
           --ours rtl/sim/fakeram_256x128.sv --ours rtl/sim/fakeram7_64x256.sv \
           --blackbox fakeram_256x128 --blackbox fakeram7_64x256 \
           --lists $(BUILD)/elab/ -f rtl/tcr.f
ELAB_RETRY_CMD = gatesyn lint --top tcr_retry_top --rules chip --no-latches \
                 --ours rtl/sim/fakeram_256x128.sv --blackbox fakeram_256x128 \
                 --lists $(BUILD)/elab-retry/ -f rtl/tcr_retry.f
ELAB_SERVO_CMD = gatesyn lint --top tcr_servo_top --rules chip --no-latches \
                 --lists $(BUILD)/elab-servo/ -f rtl/tcr_servo.f

# SYNTHESIS
# ASAP7 slow corner. Untimed ports and SDC lines that fail stop the run
# (--no-guess). GUESS-234 stays a warning because it only reports unreset
# registers that can hold one value and are removed, and it is listed in the log.
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS  ?= $(shell nproc)
synth_run = gatesyn --no-guess --allow GUESS-234 --run-record $(3)/run.json \
            tools/synth.tcl -top $(1) -f $(2) -sdc syn/$(1).sdc -out $(3) \
            -platform $(SYNTH_PLATFORM) -threads $(SYNTH_THREADS)
SYNTH_CMD       = $(call synth_run,tcr_top,$(RTL_F),$(BUILD)/synth)
SYNTH_RETRY_CMD = $(call synth_run,tcr_retry_top,rtl/tcr_retry.f,$(BUILD)/synth-retry)
SYNTH_SERVO_CMD = $(call synth_run,tcr_servo_top,rtl/tcr_servo.f,$(BUILD)/synth-servo)

export SIM SIM_OPTS

# PLACE AND ROUTE
# The stock OpenROAD flow runs with the router in place of openroad.
PNR_EXE   ?= $(shell command -v laypnr)
PNR_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE)

# EQUIVALENCE
# Proves the routed netlist against the RTL with the macros as black boxes.
EQ_CMD = tools/eqcheck.sh $(BUILD)/eqcheck $(PNR_DIR)/results/asap7/tcr_top/base/6_final.v \
         $(BUILD)/synth/stages $(NUM_CORES)
EQ_RETRY_CMD = tools/eqcheck.sh $(BUILD)/eqcheck-retry \
               $(PNR_RETRY_DIR)/results/asap7/tcr_retry_top/base/6_final.v \
               $(BUILD)/synth-retry/stages $(NUM_CORES) tcr_retry_top rtl/tcr_retry.f
EQ_SERVO_CMD = tools/eqcheck.sh $(BUILD)/eqcheck-servo \
               $(PNR_SERVO_DIR)/results/asap7/tcr_servo_top/base/6_final.v \
               $(BUILD)/synth-servo/stages $(NUM_CORES) tcr_servo_top rtl/tcr_servo.f

# GATE-LEVEL SIMULATION
# The kit's cell models run without their specify blocks, from X.
SIM_GATE_OPTS ?= -nospecify
