# ============================================================================
# Makefile : lint, test, elab and the longer sign-off targets
# ============================================================================

PBD_ROOT  := $(abspath .)
BUILD     ?= $(PBD_ROOT)/build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
SEED      ?= 1
export PBD_ROOT

# Simulation flags: assertions on, random initial state, no -march=native.
# Every test binary carries RTL line coverage and the covergroups, so make
# coverage only merges the databases of the last make test.
COVER_FLAGS ?= --coverage-line --coverage-user $(PBD_ROOT)/dv/coverage.vlt
VFLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique -O2 +define+PBD_SIM $(COVER_FLAGS)
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# C++ optimization, passed to the model's own make. The code evaluated every
# cycle and the run-time library stay at -O1. Constructors, initial values
# and coverage tables run once, so they are compiled at -O0 to save build time.
VL_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Parallelism follows the cores the run may use (nproc honours taskset).
# Verilator splits its output into files and functions small enough to
# spread over the cores, and each build's C++ compile joins the job slots of
# the calling make, so make -j N runs N compilers in all.
JOBS     ?= $(shell nproc)
VL_SPLIT ?= --output-split 8000 --output-split-cfuncs 1000

# Compiles go through ccache where the machine has it, so the Verilator
# run-time objects that every binary links, and any generated file that a
# mutant leaves unchanged, are compiled once. The cache stays in the build
# folder. Depend mode takes the compiler's own dependency list, so a miss
# costs no extra preprocessor run.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_DIR        ?= $(BUILD)/ccache
export CCACHE_BASEDIR    ?= $(BUILD)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_DEPEND     ?= 1

# Wall and processor seconds of every build and run, for make times. Without
# GNU time the steps run untimed and make times reports that.
timed = $(if $(wildcard /usr/bin/time),/usr/bin/time -f '%e %U %S' -o $(1))

TESTS :=

# ----------------------------------------------------------------------------
# Test rules
#   $(call vl_build,build,top,file list)     one Verilator binary
#   $(call vl_run,name,build,plusargs)       one test run on a binary
#   $(call vl_test,name,top,file list,plusargs)  both, binary of its own
# ----------------------------------------------------------------------------

define vl_build
.PHONY: build-$(1)
build-$(1):
	@mkdir -p $(BUILD)/$(1)
	+@$(call timed,$(BUILD)/$(1)/build.time) sh -c '$(VERILATOR) $(VFLAGS) $(VL_SPLIT) --verilate-jobs $(JOBS) \
	  -f $(3) --top-module $(2) -Mdir $(BUILD)/$(1)/obj -o $(BUILD)/$(1)/sim \
	  && $(MAKE) --no-print-directory -C $(BUILD)/$(1)/obj -f V$(2).mk $(VL_OPT)' > $(BUILD)/$(1)/build.log 2>&1 \
	  || (echo "build failed: $(1), see $(BUILD)/$(1)/build.log"; tail -20 $(BUILD)/$(1)/build.log; exit 1)
endef

# A run may name a binary that another build provides, with plusargs of its
# own (BINARY_<build> and BINARY_ARGS_<build>, set in the test lists)
vl_binary = $(or $(BINARY_$(1)),$(1))

define vl_run
TESTS += $(1)
.PHONY: run-$(1)
run-$(1): build-$(call vl_binary,$(2))
	@mkdir -p $(BUILD)/$(1)
	@cd $(BUILD)/$(1) && rm -f coverage.dat && $(call timed,run.time) $(BUILD)/$(call vl_binary,$(2))/sim $(SIM_ARGS) \
	  $(BINARY_ARGS_$(2)) $(3) > run.log 2>&1; echo $$$$? > rc
	@$(PBD_ROOT)/dv/scripts/result.sh $(BUILD)/$(1) $(1)
endef

define vl_test
$(call vl_build,$(1),$(2),$(3))
$(call vl_run,$(1),$(1),$(4))
endef

include $(sort $(wildcard dv/unit/*/test.mk dv/top/test.mk))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: all lint test times elab mutants clean

all: lint test elab

# The top-level build starts first, and the longest runs next, so that the
# short unit tests fill the cores at the end of the run instead of one long
# top-level run. Make starts the builds and generators of every goal before
# the first run, so a top-level build listed only as a prerequisite would
# share the job slots with every generator and unit build.
BUILD_FIRST := top_sim
SLOW_FIRST  := top_regress_1 top_regress_2 top_regress_3 top_target_esn0 top_target_loss_qpsk top_target_loss_apsk \
               top_target_loss_mcb top_target_detect top_wdog_slow top_e2e_dual top_e2e_qpsk top_target_throughput top_cover \
               top_phase top_bounds_sweep

test:
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results
	@printf '%s\n' $(sort $(TESTS)) > $(BUILD)/tests.txt
	@$(MAKE) --no-print-directory -k $(addprefix build-,$(BUILD_FIRST)) $(addprefix run-,$(filter $(TESTS),$(SLOW_FIRST)) \
	  $(filter-out $(SLOW_FIRST),$(TESTS))) || true
	@$(PBD_ROOT)/dv/scripts/summary.sh $(BUILD)/results $(PBD_ROOT)/dv/known_failures.txt $(BUILD)/tests.txt

# Wall and processor seconds of the builds, generators and runs of the last
# make test, slowest first
times:
	@$(PBD_ROOT)/dv/scripts/times.sh $(BUILD)

lint:
	@$(PBD_ROOT)/syn/lint.sh

elab:
	@$(PBD_ROOT)/syn/elab.sh

# Needs a finished make test: mutants run only against tests that pass.
# Mutant copies are built without line coverage, which triples the build time.
# MUTANT_IDS limits a run to the rows named, for example MUTANT_IDS="15 33".
MUTANT_IDS ?=

mutants:
	@test -d $(BUILD)/results || (echo "mutants: run make test first"; exit 1)
	@grep -lx PASS $(BUILD)/results/* 2>/dev/null | xargs -r -n1 basename > $(BUILD)/passing.txt || true
	@COVER_FLAGS= $(PYTHON) $(PBD_ROOT)/dv/scripts/mutants.py run --passing $(BUILD)/passing.txt $(MUTANT_IDS)

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Coverage of the last make test
# ----------------------------------------------------------------------------

.PHONY: coverage

coverage:
	@test -s $(BUILD)/tests.txt || (echo "coverage: run make test first"; exit 1)
	@$(PYTHON) $(PBD_ROOT)/dv/scripts/coverage.py --root $(PBD_ROOT) --build $(BUILD) \
	  --known $(PBD_ROOT)/dv/known_failures.txt

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------

TOP ?= pbd_top

# The instance is laid out unit by unit, each in its own work folder. Run
# with -j2 for two flows at a time.
PNR_UNITS ?= pbd_ctrl pbd_plan pbd_ingest pbd_out pbd_detect pbd_demap \
             pbd_estim pbd_track pbd_mf pbd_rrec pbd_llr_store pbd_ldpc

# A unit laid out in parts reads the sub-modules that syn/blocks.mk lists for
# it as macros. They are laid out first, up to the flow's abstract views, and
# checked like a unit.
include $(PBD_ROOT)/syn/blocks.mk
PNR_BLOCKS = $(foreach unit,$(filter $(PBD_SPLIT_UNITS),$(PNR_UNITS)),$(PBD_BLOCKS_$(unit)))

# Gate-level tests in Icarus of every laid-out unit. A unit without a gate
# testbench or a routed netlist fails. A unit laid out at reduced size is
# tested at that size, with the defines of its layout, and a unit laid out
# in parts with the routed netlists of its parts.
GATE_UNITS ?= $(PNR_UNITS)

.PHONY: synth pnr gate gate-top

synth:
	@BUILD=$(BUILD) $(PBD_ROOT)/syn/synth.sh $(TOP)

pnr: $(addprefix pnr-,$(PNR_UNITS))
	@$(PBD_ROOT)/syn/pnr_check.sh $(BUILD)/pnr $(PNR_BLOCKS) $(PNR_UNITS)

gate:
	@status=0; \
	$(foreach unit,$(GATE_UNITS),GATE_DEFINES="$(PBD_DEFINES_$(unit))" GATE_PARTS="$(PBD_BLOCKS_$(unit))" \
	  $(PBD_ROOT)/dv/gate/gate.sh $(unit) $(BUILD)/pnr $(BUILD)/gate/$(unit) || status=1;) \
	exit $$status

# The whole instance from the netlist of make synth: the reset test in
# Icarus with the kit's cell models, then one top-level test in Verilator.
# Icarus takes about 8 GB on the whole instance, so the two run in turn.
# Limits are wall-clock seconds and only guard against a stalled host, and
# reaching one fails the target. The Icarus compile gets 900 s on top of the
# reset test's own limit.
GATE_NETLIST        ?= $(BUILD)/synth/pbd_top/pbd_top.v
GATE_TEST           ?= wrap
GATE_CYCLES         ?= 200000
GATE_JOBS           ?= 4
GATE_RESET_TIMEOUT  ?= 4500
GATE_STEP_TIMEOUT   ?= 600
GATE_BUILD_TIMEOUT  ?= 3600
GATE_RUN_TIMEOUT    ?= 5400

gate-top:
	@test -f $(GATE_NETLIST) || (echo "gate-top: FAILED (no netlist $(GATE_NETLIST), run make synth first)"; exit 1)
	@status=0; \
	GATE_TIMEOUT=$(GATE_RESET_TIMEOUT) GATE_MEM_KB=10000000 timeout $$(($(GATE_RESET_TIMEOUT) + 900)) \
	  $(PBD_ROOT)/dv/gate/gate.sh pbd_top $(BUILD)/pnr $(BUILD)/gate/pbd_top $(GATE_NETLIST); \
	rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "gate pbd_top: FAILED (compile and run passed their limit)"; fi; \
	[ $$rc -eq 0 ] || status=1; \
	GATE_JOBS=$(GATE_JOBS) GATE_STEP_TIMEOUT=$(GATE_STEP_TIMEOUT) GATE_BUILD_TIMEOUT=$(GATE_BUILD_TIMEOUT) \
	  GATE_RUN_TIMEOUT=$(GATE_RUN_TIMEOUT) \
	  $(PBD_ROOT)/dv/gate/gate_sim.sh $(GATE_NETLIST) $(BUILD)/gate/top_$(GATE_TEST) $(GATE_TEST) \
	  $(GATE_CYCLES) || status=1; \
	if [ $$status -eq 0 ]; then echo "gate-top: PASS"; else echo "gate-top: FAILED"; fi; \
	exit $$status

# A failed flow leaves its reports short, which the check reports. The flow's
# own Makefile is not safe to run in parallel (its floorplan copies have no
# rule of their own), so each flow runs with -j1 under make -j2 pnr. With
# PNR_RESUME=1 the flow goes on from the last stage it finished.
$(foreach unit,$(PBD_SPLIT_UNITS),$(eval pnr-$(unit): $(addprefix pnr-,$(PBD_BLOCKS_$(unit)))))

pnr-%:
	@$(if $(PNR_RESUME),rm -f $(BUILD)/pnr/$*/flow.status,rm -rf $(BUILD)/pnr/$*)
	@mkdir -p $(BUILD)/pnr/$*
	@echo "pnr $*: flow log in $(BUILD)/pnr/$*/flow.log"
	@TMPDIR=/tmp TERM=xterm $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PBD_ROOT)/syn/config.mk DESIGN_NAME=$* \
	  WORK_HOME=$(BUILD)/pnr/$* $(if $(filter $*,$(PBD_BLOCK_NAMES)),generate_abstract) \
	  >> $(BUILD)/pnr/$*/flow.log 2>&1; \
	  echo $$? > $(BUILD)/pnr/$*/flow.status

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------

FORMAL := $(basename $(notdir $(wildcard $(PBD_ROOT)/dv/formal/*.sby)))

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL))

formal-%:
	@$(PBD_ROOT)/dv/formal/prove.sh $* $(BUILD)/formal

# ----------------------------------------------------------------------------
# Noiseless decodes around the rate cap, outside CI
# ----------------------------------------------------------------------------

.PHONY: rate-sweep

rate-sweep:
	@$(PYTHON) $(PBD_ROOT)/dv/scripts/rate_sweep.py $(PBD_ROOT)/rtl/ldpc/pbd_ldpc_rom.sv --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Equivalence proofs of surviving mutants
# ----------------------------------------------------------------------------

EQUIV_JOBS ?= 2

.PHONY: mutants-equiv

mutants-equiv:
	@$(PYTHON) $(PBD_ROOT)/dv/mutants/equiv/equiv.py --build $(BUILD)/mutants_equiv \
	  --jobs $(EQUIV_JOBS)
