# =============================================================================
# Makefile : lint, elaboration and simulation of Debrecen-TM
# =============================================================================

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
STA       ?= sta
ASAP7_LIB ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
BUILD     ?= build
JOBS      ?= $(shell nproc)
CXX_OPT   ?= -Os

UNITS     := distributor admission qm_slice read_sched free_walker mc_refcount

SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --unroll-count 8 --unroll-stmts 64 --timescale 1ps/1ps \
             --x-initial unique --x-assign unique -Irtl -CFLAGS -I$(CURDIR)/sw \
             --build -j $(JOBS) -MAKEFLAGS OPT_FAST=$(CXX_OPT)

RTL_SRC   := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)
TB_SRC    := $(wildcard dv/tb/* dv/unit/*/* sw/*.h)

.PHONY: all lint elab test sim clean ci synth formal coverage cov_sim

all: lint elab test

# The builds run side by side with three compile jobs each, then the
# simulations and mutants use every core
ci:
	$(MAKE) -j4 JOBS=3 lint elab sim
	$(MAKE) test mutants

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on both builds
# -----------------------------------------------------------------------------

lint:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/dtm_full.f --top-module dtm_top
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/dtm_reduced.f --top-module dtm_top_reduced
	$(SLANG) -f rtl/dtm_full.f --top dtm_top -q
	$(SLANG) -f rtl/dtm_reduced.f --top dtm_top_reduced -q

# -----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design and checks its netlist
# -----------------------------------------------------------------------------

elab:
	mkdir -p $(BUILD)/elab
	ELAB_NETLIST=$(BUILD)/elab/full.v TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/full.log \
	  -p "read_slang --unroll-limit=100000 -f rtl/dtm_full.f --top dtm_top; tcl syn/elab_check.tcl"
	! grep -nE "^ *assign [^=]+ = [0-9]+'[bh]x+;" $(BUILD)/elab/full.v
	ELAB_NETLIST=$(BUILD)/elab/reduced.v TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/reduced.log \
	  -p "read_slang --unroll-limit=100000 -f rtl/dtm_reduced.f --top dtm_top_reduced; tcl syn/elab_check.tcl"
	! grep -nE "^ *assign [^=]+ = [0-9]+'[bh]x+;" $(BUILD)/elab/reduced.v

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

$(BUILD)/tb/Vdtm_tb: $(RTL_SRC) $(TB_SRC)
	mkdir -p $(BUILD)/tb
	$(VERILATOR) $(SIM_FLAGS) -f rtl/dtm_full.f -f dv/tb/tb.f --top-module dtm_tb \
	  -Mdir $(BUILD)/tb -o Vdtm_tb

$(BUILD)/tb_reduced/Vdtm_tb: $(RTL_SRC) $(TB_SRC)
	mkdir -p $(BUILD)/tb_reduced
	$(VERILATOR) $(SIM_FLAGS) +define+DTM_TB_REDUCED -f rtl/dtm_full.f -f dv/tb/tb.f \
	  --top-module dtm_tb -Mdir $(BUILD)/tb_reduced -o Vdtm_tb

$(BUILD)/unit_%/Vtb: $(RTL_SRC) $(TB_SRC)
	mkdir -p $(BUILD)/unit_$*
	$(VERILATOR) $(SIM_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	  -Mdir $(BUILD)/unit_$* -o Vtb

sim: $(BUILD)/tb/Vdtm_tb $(BUILD)/tb_reduced/Vdtm_tb $(foreach unit,$(UNITS),$(BUILD)/unit_$(unit)/Vtb)

test: sim
	dv/run_tests.sh dv/tests.list $(BUILD) $(JOBS)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs of the unit wrappers at small sizes
# -----------------------------------------------------------------------------

FORMAL_JOBS ?= 4

formal:
	dv/formal/run_formal.sh $(BUILD)/formal $(FORMAL_JOBS)

# -----------------------------------------------------------------------------
# Coverage: line, branch and cover points of the unit and reduced testbenches
# -----------------------------------------------------------------------------

COV_FLAGS := --coverage-line --coverage-user
COV_BUILD := $(BUILD)/cov

$(COV_BUILD)/tb_reduced/Vdtm_tb: $(RTL_SRC) $(TB_SRC)
	mkdir -p $(COV_BUILD)/tb_reduced
	$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) +define+DTM_TB_REDUCED -f rtl/dtm_full.f -f dv/tb/tb.f \
	  --top-module dtm_tb -Mdir $(COV_BUILD)/tb_reduced -o Vdtm_tb

$(COV_BUILD)/unit_%/Vtb: $(RTL_SRC) $(TB_SRC)
	mkdir -p $(COV_BUILD)/unit_$*
	$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	  -Mdir $(COV_BUILD)/unit_$* -o Vtb

cov_sim: $(COV_BUILD)/tb_reduced/Vdtm_tb $(foreach unit,$(UNITS),$(COV_BUILD)/unit_$(unit)/Vtb)

coverage: cov_sim
	dv/coverage/run_coverage.sh dv/tests.list $(COV_BUILD) $(JOBS)

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy against its tests
# -----------------------------------------------------------------------------

.PHONY: mutants
mutants:
	dv/mutants/run.sh

# -----------------------------------------------------------------------------
# Synthesis: full build on ASAP7, timed at the slow corner
# -----------------------------------------------------------------------------

SYN_CELLS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
             SIMPLE_RVT_SS_nldm_211120

synth:
	mkdir -p $(BUILD)/syn/lib
	for cells in $(SYN_CELLS); do \
	  gunzip -c $(ASAP7_LIB)/asap7sc7p5t_$$cells.lib.gz > $(BUILD)/syn/lib/asap7sc7p5t_$$cells.lib; \
	done
	cp $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(BUILD)/syn/lib/
	SYN_BUILD=$(BUILD)/syn SYN_FILES=rtl/dtm_full.f SYN_TOP=dtm_top TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD)/syn/synth.log -c syn/synth.tcl
	SYN_BUILD=$(BUILD)/syn SYN_TOP=dtm_top $(STA) -no_init -exit syn/sta.tcl
	syn/summary.sh $(BUILD)/syn

# -----------------------------------------------------------------------------
# Place and route: reduced-build units on ASAP7, one flow at a time
# -----------------------------------------------------------------------------

PNR_UNITS   ?= buffer_bank read_sched
PNR_CORES   ?= 3
PNR_WORK    := $(CURDIR)/$(BUILD)/pnr
PNR_FLOW     = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
               WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)
PNR_MODELS  := $(wildcard syn/pnr/models/*.v)
PNR_BLOCKS  := syn/pnr/dtm_pnr_pkg.sv $(filter-out %_pkg.sv,$(wildcard syn/pnr/dtm_pnr_*.sv))
IVERILOG    ?= iverilog
VVP         ?= vvp
ASAP7_CELLS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: pnr pnr-lint gate

pnr-lint:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt syn/pnr/lint_waivers.vlt \
	  +define+DTM_RAM_MACROS -f rtl/dtm_reduced.f rtl/dtm_ram_tiles.sv $(PNR_MODELS) \
	  --top-module dtm_top_reduced
	for block in $(basename $(notdir $(filter-out %_pkg.sv,$(PNR_BLOCKS)))); do \
	  $(SLANG) -f rtl/dtm_full.f $(PNR_BLOCKS) --top $$block -q || exit 1; \
	done

# Each unit runs through the whole flow, then its routed nets and slack at
# both corners are read back and checked. A failing unit does not stop the
# others, but fails the target.
pnr: pnr-lint
	status=0; \
	for unit in $(PNR_UNITS); do \
	  $(PNR_FLOW) PNR_UNIT=$$unit finish && \
	  $(PNR_FLOW) PNR_UNIT=$$unit run RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl \
	    RUN_LOG_NAME_STEM=dtm_signoff; \
	  syn/pnr/check.sh $(PNR_WORK) dtm_$$unit || status=1; \
	done; \
	$(MAKE) gate || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Gate level: synthesized unit netlists from X through reset, and against RTL
# -----------------------------------------------------------------------------

GATE_UNITS   ?= $(patsubst dv/gate/tb_gate_reset_%.v,%,$(wildcard dv/gate/tb_gate_reset_*.v))
GATE_SEED    ?= 1
GATE_NETLIST  = $(PNR_WORK)/results/asap7/dtm_$(1)/base/1_2_yosys.v

# Icarus runs the PDK's own cell models, which start every flop at X
gate-reset-%:
	mkdir -p $(BUILD)/gate
	test -f $(call GATE_NETLIST,$*)
	$(IVERILOG) -g2012 -o $(BUILD)/gate/reset_$*.vvp -s tb_gate_reset_$* \
	  dv/gate/tb_gate_reset_$*.v $(call GATE_NETLIST,$*) $(ASAP7_CELLS)/*RVT*.v \
	  $(ASAP7_CELLS)/empty.v $(PNR_MODELS) 2> $(BUILD)/gate/reset_$*.compile.log
	$(VVP) -n $(BUILD)/gate/reset_$*.vvp | tee $(BUILD)/gate/reset_$*.log
	grep -q "^TEST gate_reset_$* PASS" $(BUILD)/gate/reset_$*.log

# Verilator runs the netlist beside the unit's RTL on random traffic
gate-compare-%:
	mkdir -p $(BUILD)/gate/compare_$*
	test -f $(call GATE_NETLIST,$*)
	GATE_MODELS="$(PNR_MODELS)" GATE_NETLIST=$(call GATE_NETLIST,$*) GATE_TOP=dtm_$* \
	  GATE_UNIT=$* GATE_OUT=$(BUILD)/gate/compare_$*/netlist.v TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD)/gate/compare_$*/netlist.log -c syn/pnr/gate_netlist.tcl
	$(VERILATOR) $(SIM_FLAGS) -f rtl/dtm_full.f $(BUILD)/gate/compare_$*/netlist.v \
	  $(PNR_MODELS) dv/gate/tb_gate_$*.sv --top-module tb_gate_$* \
	  -Mdir $(BUILD)/gate/compare_$* -o Vtb
	$(BUILD)/gate/compare_$*/Vtb +seed=$(GATE_SEED) +verilator+rand+reset+2 \
	  | tee $(BUILD)/gate/compare_$*.log
	grep -q "^TEST gate_$* PASS" $(BUILD)/gate/compare_$*.log

gate:
	status=0; \
	for unit in $(GATE_UNITS); do \
	  $(MAKE) gate-reset-$$unit || status=1; \
	  if [ -f dv/gate/tb_gate_$$unit.sv ]; then $(MAKE) gate-compare-$$unit || status=1; fi; \
	done; \
	exit $$status
