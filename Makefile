# =============================================================================
# Makefile : lint, elaboration and simulation of Debrecen-TM
# =============================================================================

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
BUILD     ?= build
JOBS      ?= $(shell nproc)

UNITS     := distributor admission qm_slice read_sched

SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --unroll-count 8 --unroll-stmts 64 --timescale 1ps/1ps \
             --x-initial unique --x-assign unique -Irtl -CFLAGS -I$(CURDIR)/sw \
             --build -j $(JOBS)

RTL_SRC   := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)
TB_SRC    := $(wildcard dv/tb/* dv/unit/*/* sw/*.h)

.PHONY: all lint elab test sim clean ci

all: lint elab test

ci: lint elab test mutants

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

$(BUILD)/unit_%/Vtb: $(RTL_SRC) $(TB_SRC)
	mkdir -p $(BUILD)/unit_$*
	$(VERILATOR) $(SIM_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	  -Mdir $(BUILD)/unit_$* -o Vtb

sim: $(BUILD)/tb/Vdtm_tb $(foreach unit,$(UNITS),$(BUILD)/unit_$(unit)/Vtb)

test: sim
	dv/run_tests.sh dv/tests.list $(BUILD) $(JOBS)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy against its tests
# -----------------------------------------------------------------------------

.PHONY: mutants
mutants:
	dv/mutants/run.sh
