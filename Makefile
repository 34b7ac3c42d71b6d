# =============================================================================
# Makefile : lint, elaboration and simulation of Debrecen-TM
# =============================================================================

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
STA       ?= sta
ASAP7_LIB ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
BUILD     ?= build
CORES     := $(shell nproc)
JOBS      ?= $(CORES)
CXX_OPT   ?= -O2
TASK_OPT  ?= -O0
UNIT_OPT  ?= -Os
GATE_OPT  ?= -Os
COV       ?= --coverage-line --coverage-user
OBJCACHE  ?= $(if $(shell command -v ccache),ccache)

UNITS     := distributor admission qm_slice read_sched free_walker mc_refcount

# Flops start from random values (--x-initial unique and +verilator+rand+reset+2
# at run time). X assignments get fixed values, because --x-assign unique made
# the start values of the assertions' $past registers into scheduling
# triggers and added a fifth to the C++ compile time.
SIM_BASE  := --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --unroll-count 8 --unroll-stmts 64 --timescale 1ps/1ps \
             --x-initial unique --x-assign fast -Irtl -CFLAGS -I$(CURDIR)/sw
SIM_FLAGS := --binary $(SIM_BASE) --build -j $(JOBS) -MAKEFLAGS OPT_FAST=$(GATE_OPT)

# Testbenches are verilated first and then compiled by a sub-make. Under a
# parallel make the sub-make takes its jobs from the caller, so builds side by
# side share the cores. Otherwise it runs JOBS compile jobs of its own.
# The top-level testbenches are compiled at CXX_OPT, and their test tasks at
# TASK_OPT (see dv/sim_opt.mk). Their large functions are split, because GCC
# spends over 15 minutes at -O2 on the one unsplit sequential-logic function
# of the full build. The unit testbenches keep UNIT_OPT for every file.
TB_FLAGS  := --main --exe $(SIM_BASE)

# Verilator's gate deduplication is off for the RTL testbenches. It merges
# nothing in them, so their generated code is byte-identical without it, and
# it took most of the time of each verilation, mutant copies included.
RTL_TB    := $(TB_FLAGS) -fno-dedup
TOP_SPLIT := --output-split-cfuncs 2000
TB_MAKE    = +$(MAKE) -C $(@D) -f $(1).mk -f $(CURDIR)/dv/sim_opt.mk \
             $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) \
             OPT_FAST=$(2) OPT_GLOBAL=$(2) TASK_OPT=$(3) OBJCACHE=$(OBJCACHE)

# One compiler cache for the builds and the mutant copies under the build
# folder, so a mutant recompiles only what its fault changes
export CCACHE_DIR       ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR   ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE   ?= 4G

RTL_SRC   := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)
TB_SRC    := $(wildcard dv/tb/* dv/unit/*/* sw/*.h)

.PHONY: all lint elab test sim clean ci synth formal coverage

all: lint elab test

# Lint, elaboration, the proofs and the builds share the cores first. The
# proofs are named first, so that they start at once and run beside the
# compiles. Make starts its goals in order, and a proof run named last only
# started after every testbench build, with cores left idle. The
# simulations and then the mutants use every core.
CI_STAGE  := bash -c 'TIMEFORMAT="ci stage $$0: %0R s wall, %0U s user, %0S s system"; time "$$@"'

ci:
	$(CI_STAGE) builds $(MAKE) -j$(CORES) formal lint elab sim sim-forms FORMAL_JOBS=$(FORMAL_CI_JOBS)
	$(CI_STAGE) tests $(MAKE) coverage
	$(CI_STAGE) mutants $(MAKE) mutants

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
	$(VERILATOR) $(RTL_TB) $(TOP_SPLIT) -f rtl/dtm_full.f -f dv/tb/tb.f --top-module dtm_tb \
	  -Mdir $(BUILD)/tb -o Vdtm_tb
	$(call TB_MAKE,Vdtm_tb,$(CXX_OPT),$(TASK_OPT))

$(BUILD)/tb_reduced/Vdtm_tb: $(RTL_SRC) $(TB_SRC)
	mkdir -p $(BUILD)/tb_reduced
	$(VERILATOR) $(RTL_TB) $(TOP_SPLIT) $(COV) +define+DTM_TB_REDUCED -f rtl/dtm_full.f \
	  -f dv/tb/tb.f --top-module dtm_tb -Mdir $(BUILD)/tb_reduced -o Vdtm_tb
	$(call TB_MAKE,Vdtm_tb,$(CXX_OPT),$(TASK_OPT))

$(BUILD)/unit_%/Vtb: $(RTL_SRC) $(TB_SRC)
	mkdir -p $(BUILD)/unit_$*
	$(VERILATOR) $(RTL_TB) $(COV) -f dv/unit/$*/files.f --top-module tb_$* \
	  -Mdir $(BUILD)/unit_$* -o Vtb
	$(call TB_MAKE,Vtb_$*,$(UNIT_OPT))

sim: $(BUILD)/tb/Vdtm_tb $(BUILD)/tb_reduced/Vdtm_tb $(foreach unit,$(UNITS),$(BUILD)/unit_$(unit)/Vtb)

test: sim
	dv/run_tests.sh dv/tests.list $(BUILD) $(JOBS)

.PHONY: test-extended
test-extended: $(BUILD)/tb/Vdtm_tb $(BUILD)/tb_reduced/Vdtm_tb
	dv/run_tests.sh dv/tests_extended.list $(BUILD) $(JOBS)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs of the unit wrappers at small sizes
# -----------------------------------------------------------------------------

FORMAL_JOBS      ?= 4
FORMAL_CI_JOBS   := $(shell echo $$(( $(CORES) > 4 ? 2 : 1 )))

# The runner limits each proof by the CPU time of its processes, so proofs
# that share the cores with the builds are not cut short.
formal:
	dv/formal/run_formal.sh $(BUILD)/formal $(FORMAL_JOBS)

# -----------------------------------------------------------------------------
# Simulation forms: word-wide logic of the simulation against the gate form
# -----------------------------------------------------------------------------
# A module may give Verilator a faster form of its logic under `ifdef
# VERILATOR. Yosys proves it equal to the form that synthesis reads, for both
# configurations, so the simulations test the synthesized logic.

# Each entry is a module, with the configuration to build it for after a colon
SIM_FORMS := dtm_qm_enq_arb:FULL_CFG dtm_qm_enq_arb:REDUCED_CFG dtm_secded_dec

.PHONY: sim-forms
sim-forms:
	mkdir -p $(BUILD)/sim_forms
	for form in $(SIM_FORMS); do \
	  module=$${form%%:*}; \
	  params=$$(case $$form in *:*) echo "-G CFG=dtm_pkg::$${form#*:}";; esac); \
	  log=$(BUILD)/sim_forms/$$(echo $$form | tr : _).log; \
	  read="read_slang --unroll-limit=100000 -DSYNTHESIS $$params -f rtl/dtm_full.f \
	        --top $$module"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $$log -p \
	    "$$read; proc; opt_clean; rename -top gold; design -stash gold; \
	     $$read -DVERILATOR; proc; opt_clean; rename -top gate; design -stash gate; \
	     design -copy-from gold -as gold gold; design -copy-from gate -as gate gate; \
	     async2sync; equiv_make gold gate equiv; hierarchy -top equiv; \
	     equiv_simple; equiv_induct; equiv_status -assert" || exit 1; \
	  echo "$$form: $$(grep -A2 'Executing EQUIV_STATUS' $$log | tail -1)"; \
	done

# -----------------------------------------------------------------------------
# Coverage: line, branch and cover points of the unit and reduced testbenches
# -----------------------------------------------------------------------------
# The unit and reduced-build testbenches are built with coverage, so the runs
# of make test also write the coverage data.

coverage: test
	dv/coverage/run_coverage.sh dv/tests.list $(BUILD)

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy against its tests
# -----------------------------------------------------------------------------

# The copies are built with the flags of make sim and reuse the cache entries
# of these builds, so each fault recompiles only what it reaches.
.PHONY: mutants
mutants: $(BUILD)/tb/Vdtm_tb $(BUILD)/tb_reduced/Vdtm_tb $(foreach unit,$(UNITS),$(BUILD)/unit_$(unit)/Vtb)
	BUILD=$(BUILD) dv/mutants/run.sh

# -----------------------------------------------------------------------------
# Synthesis: every unit of the full build on its own, timed at the slow corner
# -----------------------------------------------------------------------------

SYN       := $(BUILD)/syn
SYN_JOBS  ?= 3
SYN_UNITS := $(shell awk '!/^\#/ && NF { print $$1 }' syn/units.txt)
SYN_CELLS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
             SIMPLE_RVT_SS_nldm_211120

.PHONY: synth syn-units
synth:
	$(MAKE) -k -j$(SYN_JOBS) syn-units
	syn/summary.py $(SYN) syn/units.txt | tee $(SYN)/summary.txt

syn-units: $(SYN)/timing.done

$(SYN)/lib/.done:
	mkdir -p $(SYN)/lib
	for cells in $(SYN_CELLS); do \
	  gunzip -c $(ASAP7_LIB)/asap7sc7p5t_$$cells.lib.gz > $(SYN)/lib/asap7sc7p5t_$$cells.lib; \
	done
	cp $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(SYN)/lib/
	touch $@

# The whole build is elaborated once, and every unit job takes its own part.
# Identical instances then share one module, so each is synthesized once.
$(SYN)/design.il: $(RTL_SRC) syn/share_modules.py
	mkdir -p $(SYN)
	TMPDIR=/tmp $(YOSYS) -q -l $(SYN)/elaborate.log -p \
	  "read_slang --best-effort-hierarchy --unroll-limit=100000 -DSYNTHESIS \
	   -f rtl/dtm_full.f --top dtm_top; write_rtlil $(SYN)/instances.il; \
	   select dtm_top; write_json -selected $(SYN)/top.json"
	syn/share_modules.py $(SYN)/instances.il $@
	rm $(SYN)/instances.il

# Every job has its own temporary folder, because ABC's shared library cache
# in /tmp can be left broken by another run
$(SYN)/%/netlist.v: $(SYN)/design.il $(SYN)/lib/.done syn/synth_unit.tcl syn/macro_lib.tcl
	mkdir -p $(SYN)/$*
	tmp=$$(mktemp -d /tmp/dtmsyn.XXXXXX) && \
	instance=$$(awk '$$1 == "$*" { print $$2 }' syn/units.txt) && \
	leaf=$${instance##*.} && \
	SYN_BUILD=$(SYN)/$* SYN_LIB=$(SYN)/lib SYN_DESIGN=$(SYN)/design.il \
	SYN_UNIT=dtm_$* SYN_MODULE="dtm_$${leaf#u_}\$$dtm_top.$$instance" TMPDIR=$$tmp \
	  /usr/bin/time -f "%e s %M KB" -o $(SYN)/$*/usage.txt \
	  $(YOSYS) -q -l $(SYN)/$*/synth.log -c syn/synth_unit.tcl; \
	status=$$?; rm -rf $$tmp; exit $$status
	syn/registered_outputs.py $(SYN)/$*/flat.json > $(SYN)/$*/outputs.txt
	rm $(SYN)/$*/flat.json

$(SYN)/timing.done: $(foreach unit,$(SYN_UNITS),$(SYN)/$(unit)/netlist.v) \
                    syn/port_delays.py syn/sta_unit.tcl syn/time_units.sh
	syn/time_units.sh $(SYN) syn/units.txt $(SYN_JOBS)
	touch $@

# -----------------------------------------------------------------------------
# Place and route: reduced-build units on ASAP7, one flow at a time
# -----------------------------------------------------------------------------

PNR_UNITS   ?= read_sched distributor mc_refcount link_memory qm_slice_main qm_slice_lanes \
               replicator ingress_main ingress_intake admission_main admission_counters \
               control_main control_shadow control_queues \
               egress egress_sched buffer_bank
PNR_CORES   ?= 2
PNR_WORK    := $(CURDIR)/$(BUILD)/pnr
PNR_FLOW     = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
               WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)
PNR_MODELS  := $(wildcard syn/pnr/models/*.v)
PNR_BLOCKS  := syn/pnr/dtm_pnr_pkg.sv $(filter-out %_pkg.sv,$(wildcard syn/pnr/dtm_pnr_*.sv))
IVERILOG    ?= iverilog
VVP         ?= vvp
ASAP7_CELLS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: pnr pnr-lint pnr-check gate

pnr-lint:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt syn/pnr/lint_waivers.vlt \
	  +define+DTM_RAM_MACROS -f rtl/dtm_reduced.f rtl/dtm_ram_tiles.sv $(PNR_MODELS) \
	  --top-module dtm_top_reduced
	for block in $(basename $(notdir $(filter-out %_pkg.sv,$(PNR_BLOCKS)))); do \
	  $(SLANG) -f rtl/dtm_full.f $(PNR_BLOCKS) --top $$block -q || exit 1; \
	done

# Each unit runs through the whole flow, then its routed nets and slack at
# both corners are read back, and one table checks every unit. A failing unit
# does not stop the others, but fails the target. The logs and reports of
# each run are copied into its results folder, so that they stay with the
# results when these are gathered from several runs.
PNR_KEEP = for folder in logs reports; do \
             source=$(PNR_WORK)/$$folder/asap7/dtm_$$unit/base; \
             kept=$(PNR_WORK)/results/asap7/dtm_$$unit/base/$$folder; \
             rm -rf $$kept; \
             if [ -d $$source ]; then mkdir -p $$(dirname $$kept) && cp -r $$source $$kept; fi; \
           done

pnr: pnr-lint
	status=0; \
	for unit in $(PNR_UNITS); do \
	  $(PNR_FLOW) PNR_UNIT=$$unit finish && \
	  $(PNR_FLOW) PNR_UNIT=$$unit run RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl \
	    RUN_LOG_NAME_STEM=dtm_signoff; \
	  $(PNR_KEEP); \
	done; \
	syn/pnr/check.sh $(PNR_WORK) $(PNR_UNITS) || status=1; \
	$(MAKE) gate || status=1; \
	exit $$status

pnr-check:
	syn/pnr/check.sh $(PNR_WORK) $(PNR_UNITS)

# -----------------------------------------------------------------------------
# Gate level: synthesized unit netlists from X through reset, and against RTL
# -----------------------------------------------------------------------------

# Reset runs on the layout flow's netlist. The other units' reset testbenches
# take the unit netlists, which carry one module per port or slice index.
GATE_UNITS   ?= buffer_bank read_sched
GATE_SEED    ?= 1
GATE_NETLIST  = $(PNR_WORK)/results/asap7/dtm_$(1)/base/1_2_yosys.v

# Reset run of one netlist, given the test name, the netlist and the stem of
# the files it writes. Icarus runs the PDK's own cell models, which start
# every flop at X. The testbench takes its port widths from a header written
# from the netlist, which also fails on a port the testbench leaves open. A
# port width that the netlist does not match is only a warning in Icarus, so
# the compile log is searched for it.
define GATE_RESET
mkdir -p $(3)_ports
dv/gate/gate_ports.py $(2) dv/gate/tb_$(1).v -o $(3)_ports/gate_ports.vh
$(IVERILOG) -g2012 -Idv/gate -I$(3)_ports -o $(3).vvp -s tb_$(1) \
  dv/gate/tb_$(1).v $(2) $(ASAP7_CELLS)/*RVT*.v \
  $(ASAP7_CELLS)/empty.v $(PNR_MODELS) 2> $(3).compile.log
! grep -i "port.*expects" $(3).compile.log
$(VVP) -n $(3).vvp | tee $(3).log
grep -q "^TEST $(1) PASS" $(3).log
endef

gate-reset-%:
	mkdir -p $(BUILD)/gate
	test -f $(call GATE_NETLIST,$*)
	$(call GATE_RESET,gate_reset_$*,$(call GATE_NETLIST,$*),$(BUILD)/gate/reset_$*)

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

# -----------------------------------------------------------------------------
# Gate level: the whole reduced build as one netlist
# -----------------------------------------------------------------------------

GATE_TOP       := $(BUILD)/gate/top
GATE_TESTS     ?= sf_directed mc_groups
GATE_TB_FLAGS  := +define+DTM_TB_REDUCED +define+DTM_TB_GATE

.PHONY: gate-top-reset gate-top-test

$(GATE_TOP)/netlist.v $(GATE_TOP)/plain.v &: $(RTL_SRC) $(PNR_MODELS) $(SYN)/lib/.done \
                                             syn/gate_synth.tcl
	mkdir -p $(GATE_TOP)
	tmp=$$(mktemp -d /tmp/dtmgate.XXXXXX) && \
	GATE_BUILD=$(GATE_TOP) GATE_LIB=$(SYN)/lib TMPDIR=$$tmp \
	  /usr/bin/time -f "%e s %M KB" -o $(GATE_TOP)/usage.txt \
	  $(YOSYS) -q -l $(GATE_TOP)/synth.log -c syn/gate_synth.tcl; \
	status=$$?; rm -rf $$tmp; exit $$status
	grep -E "^ +[0-9]+ +[0-9.E+-]+ +dtm_top_reduced$$" $(GATE_TOP)/area.rpt

$(GATE_TOP)/tb/Vdtm_tb: $(GATE_TOP)/plain.v $(PNR_MODELS) $(TB_SRC) rtl/dtm_pkg.sv \
                        dv/gate/hier_blocks.vlt
	mkdir -p $(GATE_TOP)/tb
	$(VERILATOR) $(SIM_FLAGS) $(GATE_TB_FLAGS) --hierarchical dv/gate/hier_blocks.vlt \
	  rtl/dtm_pkg.sv $(GATE_TOP)/plain.v $(PNR_MODELS) -f dv/tb/tb.f --top-module dtm_tb \
	  -Mdir $(GATE_TOP)/tb -o Vdtm_tb

# The top-level tests of the reduced build, checked against the reference model
gate-top-test: $(GATE_TOP)/tb/Vdtm_tb
	status=0; \
	for test in $(GATE_TESTS); do \
	  start=$$(date +%s); \
	  timeout 7200 $(GATE_TOP)/tb/Vdtm_tb +test=$$test +verilator+rand+reset+2 \
	    > $(GATE_TOP)/$$test.log 2>&1; \
	  code=$$?; \
	  if [ $$code -eq 0 ] && grep -q "^TEST $$test PASS" $(GATE_TOP)/$$test.log; then \
	    echo "pass gate_$$test $$(( $$(date +%s) - start ))s"; \
	  else \
	    echo "FAIL gate_$$test $$(( $$(date +%s) - start ))s (exit $$code)"; status=1; \
	  fi; \
	done; \
	exit $$status

gate-top-reset: $(GATE_TOP)/netlist.v
	$(call GATE_RESET,gate_top_reset,$<,$(GATE_TOP)/reset)

# -----------------------------------------------------------------------------
# Gate level: one unit's netlist in the reduced build's RTL
# -----------------------------------------------------------------------------
# The whole reduced netlist is more than Verilator can build here, so each
# unit of the layout flow takes its turn as a netlist in the RTL of the rest.

GATE_UNIT_LIST ?= read_sched buffer_bank replicator egress_sched mc_refcount distributor \
                  link_memory admission control qm_slice ingress egress
GATE_UNIT_TIME ?= 7200

# Units with one instance per port or slice get one netlist per index
GATE_INDEXED   := egress_sched:PORT=4 egress:PORT=4 ingress:PORT=4 qm_slice:SLICE=2
GATE_INDEX      = $(patsubst $(1):%,%,$(filter $(1):%,$(GATE_INDEXED)))

# The cell bank has no layout block. It is synthesized from its RTL module
# with the parameters of the reduced buffer and of the layout flow, and its
# plain netlist is renamed dtm_gate_buffer_bank to sit beside the RTL.
GATE_PARAMS_buffer_bank := Rows=256 PortW=2
GATE_NETLIST_TOP         = $(if $(GATE_PARAMS_$(1)),dtm_gate_$(1),dtm_pnr_$(1))

.PHONY: gate-units
.PRECIOUS: $(BUILD)/gate/unit_%/netlist.v $(BUILD)/gate/unit_%/plain.v \
           $(BUILD)/gate/unit_%/shim.sv $(BUILD)/gate/unit_%/tb/Vdtm_tb

$(BUILD)/gate/unit_%/netlist.v $(BUILD)/gate/unit_%/plain.v: $(RTL_SRC) $(PNR_MODELS) \
                                  $(PNR_BLOCKS) $(SYN)/lib/.done syn/gate_synth.tcl
	mkdir -p $(@D)
	index=$(call GATE_INDEX,$*); \
	for value in $$(if [ -n "$$index" ]; then seq 0 $$(( $${index#*=} - 1 )); else echo -; fi); do \
	  out=$(@D)$$([ $$value = - ] || echo /index_$$value); \
	  mkdir -p $$out; \
	  tmp=$$(mktemp -d /tmp/dtmgate.XXXXXX) && \
	  GATE_UNIT=$* GATE_INDEX=$${value#-} GATE_PARAMS="$(GATE_PARAMS_$*)" \
	  GATE_BUILD=$$out GATE_LIB=$(SYN)/lib TMPDIR=$$tmp \
	    /usr/bin/time -f "%e s %M KB" -o $$out/usage.txt \
	    $(YOSYS) -q -l $$out/synth.log -c syn/gate_synth.tcl; \
	  status=$$?; rm -rf $$tmp; [ $$status -eq 0 ] || exit $$status; \
	  grep -E "^ +[0-9]+ +[0-9.E+-]+ +cells$$" $$out/area.rpt || exit 1; \
	done; \
	if [ -n "$$index" ]; then \
	  cat $(@D)/index_*/netlist.v > $(@D)/netlist.v && cat $(@D)/index_*/plain.v > $(@D)/plain.v; \
	fi

$(BUILD)/gate/unit_%/shim.sv: $(BUILD)/gate/unit_%/plain.v dv/gate/gate_shim.py
	dv/gate/gate_shim.py rtl/dtm_$*.sv dtm_$* $(call GATE_NETLIST_TOP,$*) $< -o $@ \
	  $(addprefix --index ,$(call GATE_INDEX,$*)) $(addprefix --param ,$(GATE_PARAMS_$*))

# The testbench reads signals inside these units by name, so their runs take
# the gate-level test set, with the reduced top's RTL wrapper as the design
GATE_BY_NAME   := control buffer_bank
GATE_UNIT_TB    = $(if $(filter $(1),$(GATE_BY_NAME)),$(GATE_TB_FLAGS),+define+DTM_TB_REDUCED)
GATE_UNIT_TOP   = $(if $(filter $(1),$(GATE_BY_NAME)),rtl/dtm_top_reduced.sv)

# The unit's RTL file leaves the list, and the shim takes its module name
$(BUILD)/gate/unit_%/tb/Vdtm_tb: $(BUILD)/gate/unit_%/shim.sv $(BUILD)/gate/unit_%/plain.v \
                                 $(RTL_SRC) $(TB_SRC) $(PNR_MODELS)
	mkdir -p $(@D)
	date +%s > $(@D)/build_start
	grep -vx "rtl/dtm_$*.sv" rtl/dtm_full.f > $(@D)/rtl.f
	$(VERILATOR) $(TB_FLAGS) $(TOP_SPLIT) $(call GATE_UNIT_TB,$*) -f $(@D)/rtl.f \
	  $(call GATE_UNIT_TOP,$*) $(BUILD)/gate/unit_$*/shim.sv $(BUILD)/gate/unit_$*/plain.v $(PNR_MODELS) \
	  -f dv/tb/tb.f --top-module dtm_tb -Mdir $(@D) -o Vdtm_tb
	+/usr/bin/time -f "%e s %M KB" -o $(@D)/usage.txt \
	  $(MAKE) -C $(@D) -f Vdtm_tb.mk -f $(CURDIR)/dv/sim_opt.mk \
	  $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) OPT_FAST=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT) \
	  TASK_OPT=$(TASK_OPT) OBJCACHE=$(OBJCACHE)
	echo "$$(( $$(date +%s) - $$(cat $(@D)/build_start) )) s" > $(@D)/build_time.txt

gate-unit-top-%: $(BUILD)/gate/unit_%/tb/Vdtm_tb
	status=0; \
	for test in $(GATE_TESTS); do \
	  log=$(BUILD)/gate/unit_$*/$$test.log; \
	  start=$$(date +%s); \
	  timeout $(GATE_UNIT_TIME) $< +test=$$test +verilator+rand+reset+2 > $$log 2>&1; \
	  code=$$?; \
	  if [ $$code -eq 0 ] && grep -q "^TEST $$test PASS" $$log; then \
	    echo "pass gate_$*_$$test $$(( $$(date +%s) - start ))s"; \
	  else \
	    echo "FAIL gate_$*_$$test $$(( $$(date +%s) - start ))s (exit $$code)"; status=1; \
	  fi; \
	done; \
	exit $$status

gate-unit-reset-%: $(BUILD)/gate/unit_%/netlist.v
	test -f dv/gate/tb_gate_reset_$*.v
	$(call GATE_RESET,gate_reset_$*,$<,$(BUILD)/gate/unit_$*/reset)

gate-units:
	status=0; \
	for unit in $(GATE_UNIT_LIST); do \
	  $(MAKE) gate-unit-top-$$unit || status=1; \
	  if [ -f dv/gate/tb_gate_reset_$$unit.v ]; then \
	    $(MAKE) gate-unit-reset-$$unit || status=1; \
	  else \
	    echo "skip gate_reset_$$unit (no reset testbench)"; \
	  fi; \
	done; \
	exit $$status

gate:
	status=0; \
	for unit in $(GATE_UNITS); do \
	  $(MAKE) gate-reset-$$unit || status=1; \
	  if [ -f dv/gate/tb_gate_$$unit.sv ]; then $(MAKE) gate-compare-$$unit || status=1; fi; \
	done; \
	$(MAKE) gate-top-reset || status=1; \
	$(MAKE) gate-top-test || status=1; \
	$(MAKE) gate-units || status=1; \
	exit $$status
