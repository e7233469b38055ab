# Omaha-DSP core complex: lint, elaboration, simulation and tests.
#
#   make lint              Verilator -Wall and slang on both configurations (behavioural RAM
#                          model and ASAP7 RAM mapping), Verible format check
#   make elab              Yosys (read_slang) elaboration of both configurations: hierarchy,
#                          processes, netlist check and no latches
#   make test              every program of dv/tests/cases/tests.list on its configurations with
#                          the scoreboard, the QEMU comparisons and random streams
#   make sim PROG=x.elf CONFIG=npu-control|sensor-hub   one program (default: alu_reg)
#   make bench             benchmarks on npu-control: FIR MACs per cycle, IPC, RV32IMC ratio,
#                          FIR under AXI slave traffic, control-code IPC, interrupt latency
#   make coverage          coverage builds of both configurations (line, branch, cover points),
#                          every top-level test with its data file, merged and filtered to
#                          rtl/; fails below 90 % of lines or branches (not part of CI)
#   make format            rewrite rtl/ and dv/ SystemVerilog in the project's format
#   make synth             npu-control synthesized for ASAP7 and timed at the slow corner
#   make formal            SymbiYosys proofs of the FIFO, spill register, arbiters and TCM
#   make clean
BUILD_DIR ?= build
CONFIG    ?= npu-control
CONFIGS   := npu-control sensor-hub
PYTHON    ?= python3
comma     := ,
space     := $(subst ,, )

cfg_sel_npu-control := 0
cfg_sel_sensor-hub  := 1
# Simulation variants CONFIG-asap7: the configuration with the TCMs on the simulation models
# of the ASAP7 RAM macros (OD_TECH_ASAP7), for the tests that tests.list names with such a
# configuration; their programs are those of CONFIG, loaded through the AXI slave.
SIM_VARIANTS               := $(CONFIGS) npu-control-asap7 sensor-hub-asap7
cfg_sel_npu-control-asap7  := 0
cfg_sel_sensor-hub-asap7   := 1
sim_defs_npu-control-asap7 = -DOD_TECH_ASAP7 -f $(ASAP7_F)
sim_defs_sensor-hub-asap7  = -DOD_TECH_ASAP7 -f $(ASAP7_F)
top_npu-control     := od_top
top_sensor-hub      := od_top_sensor_hub

# ---------------------------------------------------------------------------------------------
# Sources
# ---------------------------------------------------------------------------------------------
RTL_F     := rtl/od_top.f
# simulation models of the ASAP7 RAM macros, for the OD_TECH_ASAP7 mapping (not for synthesis)
ASAP7_F   := rtl/common/tech/od_tech_asap7.f
RTL_INC   := +incdir+rtl/pkg
DV_INC    := +incdir+dv/env +incdir+dv/tb +incdir+dv/model
DV_SV     := $(wildcard dv/env/*_if.sv dv/tb/*_if.sv) dv/env/od_env_pkg.sv dv/tb/od_tb_top.sv
DV_DEPS   := $(wildcard dv/env/*.sv dv/env/*.svh dv/tb/*.sv dv/tb/*.svh dv/model/*.svh)
MODEL_CC  := $(filter-out dv/model/od_model_main.cc,$(wildcard dv/model/*.cc))
TB_CC     := dv/tb/od_tb_elf.cc $(MODEL_CC)
SV_FILES   = $(shell find rtl dv -name '*.sv' -o -name '*.svh')
RTL_DEPS   = $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

# ---------------------------------------------------------------------------------------------
# Verilator simulation models, one per configuration
# ---------------------------------------------------------------------------------------------
VERILATOR       ?= verilator
VERILATOR_FLAGS := --binary --timing --assert -DOD_ASSERT_ON -j 0 \
                   --x-initial unique --x-assign unique --timescale 1ps/1ps \
                   lint/verilator.vlt -CFLAGS "-O1 -std=c++17" --top-module od_tb_top
SIM_ARGS        := +verilator+rand+reset+2

sim_bin = $(BUILD_DIR)/sim/$(1)/Vod_tb_top

define SIM_RULE
$(call sim_bin,$(1)): $(RTL_DEPS) $(DV_DEPS) $(TB_CC) lint/verilator.vlt
	@mkdir -p $(BUILD_DIR)/sim/$(1)
	$(VERILATOR) $(VERILATOR_FLAGS) -GCfgSel=$(cfg_sel_$(1)) $(sim_defs_$(1)) $(RTL_INC) \
	  $(DV_INC) -f $(RTL_F) $(DV_SV) $(abspath $(TB_CC)) --Mdir $(BUILD_DIR)/sim/$(1) -o Vod_tb_top \
	  > $(BUILD_DIR)/sim/$(1)/build.log 2>&1 || (tail -40 $(BUILD_DIR)/sim/$(1)/build.log; false)
endef
$(foreach c,$(SIM_VARIANTS),$(eval $(call SIM_RULE,$(c))))

# ---------------------------------------------------------------------------------------------
# Programs: dv/tests/cases/NAME.S or NAME.c, linked per configuration
# ---------------------------------------------------------------------------------------------
RV_CC     ?= riscv64-unknown-elf-gcc
RV_ARCH   := -march=rv32imfc_zicsr -mabi=ilp32f
RV_CFLAGS := $(RV_ARCH) -O2 -g -static -nostdlib -nostartfiles -ffreestanding \
             -fno-builtin -Isw/include -Idv/tests/cases -I$(BUILD_DIR)/sw/gen
# The timing chapter's cycle figures, for the timing programs' expected counts.
TIMING_SPEC := $(BUILD_DIR)/sw/gen/od_timing_spec.h
SW_DEPS   := sw/crt0.S $(wildcard sw/include/*.h dv/tests/cases/*.h) $(TIMING_SPEC)
$(TIMING_SPEC): doc/timing.rst dv/scripts/timing_spec.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/timing_spec.py doc/timing.rst -o $@
TESTS_LIST := dv/tests/cases/tests.list

define PROG_RULE
$(BUILD_DIR)/sw/$(1)/%.elf: dv/tests/cases/%.S $(SW_DEPS) sw/link/$(1).ld
	@mkdir -p $$(@D)
	$(RV_CC) $(RV_CFLAGS) -T sw/link/$(1).ld sw/crt0.S $$< -o $$@ -lgcc
$(BUILD_DIR)/sw/$(1)/%.elf: dv/tests/cases/%.c $(SW_DEPS) sw/link/$(1).ld
	@mkdir -p $$(@D)
	$(RV_CC) $(RV_CFLAGS) -T sw/link/$(1).ld $$(if $$(filter nocrt_%,$$*),,sw/crt0.S) $$< \
	  -o $$@ -lgcc
$(BUILD_DIR)/sw/$(1)/%.elf: $(BUILD_DIR)/sw/gen/%.S $(SW_DEPS) sw/link/$(1).ld
	@mkdir -p $$(@D)
	$(RV_CC) $(RV_CFLAGS) -T sw/link/$(1).ld sw/crt0.S $$< -o $$@ -lgcc
endef
$(foreach c,$(CONFIGS),$(eval $(call PROG_RULE,$(c))))

# Constrained-random instruction streams on fixed seeds: random_KIND_SEED, a body of
# RANDOM_COUNT static instructions (it fits the sensor-hub ITCM) run RANDOM_ITERS times, some
# 20,000 to 50,000 retired instructions each, on both configurations against the reference
# model. QEMU runs the first seed of every kind it can execute (RANDOM_KINDS_QEMU: no DSP
# extension, interrupts, AXI or peripheral accesses) on both configurations. make test fails
# unless at least MIN_COMPARED instructions were compared with the reference model.
RANDOM_KINDS_QEMU  := mixed hazard branch mem compressed fp trap
RANDOM_KINDS_MODEL := full dsp dspcore
RANDOM_SEEDS       := 1 2 3 4 5 6 7 8 9 10 11 12 13 14
RANDOM_COUNT       := 500
RANDOM_ITERS       := 60
MIN_COMPARED       := 10000000
RANDOM_STREAMS := $(foreach k,$(RANDOM_KINDS_QEMU) $(RANDOM_KINDS_MODEL),\
  $(foreach s,$(RANDOM_SEEDS),$(k)_$(s)))
$(BUILD_DIR)/sw/gen/random_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --kind $(word 1,$(subst _, ,$*)) \
	  --seed $(word 2,$(subst _, ,$*)) --count $(RANDOM_COUNT) --iters $(RANDOM_ITERS) -o $@

TEST_ELFS = $(shell awk '!/^\#/ && NF {n = split($$2, c, ","); \
  for (i = 1; i <= n; i++) {sub(/-asap7$$/, "", c[i]); \
  print "$(BUILD_DIR)/sw/" c[i] "/" $$1 ".elf"}}' $(TESTS_LIST))
RANDOM_ELFS = $(foreach c,$(CONFIGS),$(foreach s,$(RANDOM_STREAMS),\
  $(BUILD_DIR)/sw/$(c)/random_$(s).elf))

# ---------------------------------------------------------------------------------------------
# Unit testbenches. Each dv/unit/UNIT/TOP.f lists the RTL it needs and the testbench; TOP takes
# the configuration as parameter CfgSel. UNIT_TBS names UNIT:TOP pairs, built for both
# configurations; dv/unit/units.list names the runs (seeds, plusargs).
# ---------------------------------------------------------------------------------------------
UNIT_TBS    := axi_slave:od_axi_slave_tb biu:od_biu_tb irq:od_irq_tb mac:od_mac_tb \
               pmp:od_pmp_tb fpu:od_fpu_tb debug:od_debug_tb debug:od_debug_mem_tb \
               loop_buffer:od_loop_buffer_tb align:od_align_tb hpm:od_hpm_tb
UNIT_LIST   := dv/unit/units.list
UNIT_VFLAGS := --binary --timing --assert -DOD_ASSERT_ON -j 0 --x-initial unique \
               --x-assign unique --timescale 1ps/1ps lint/verilator.vlt -CFLAGS "-O1 -std=c++17"

unit_bin = $(BUILD_DIR)/unit/$(1)/$(3)/V$(2)

# $(1) unit folder, $(2) top module, $(3) configuration
define UNIT_RULE
$(call unit_bin,$(1),$(2),$(3)): $(RTL_DEPS) $(wildcard dv/unit/$(1)/*) $(MODEL_CC) \
    lint/verilator.vlt
	@mkdir -p $$(@D)
	$(VERILATOR) $(UNIT_VFLAGS) -GCfgSel=$(cfg_sel_$(3)) $(RTL_INC) +incdir+dv/unit/$(1) \
	  +incdir+dv/model -f dv/unit/$(1)/$(2).f --top-module $(2) --Mdir $$(@D) -o V$(2) \
	  > $$(@D)/build.log 2>&1 || (tail -40 $$(@D)/build.log; false)
endef
$(foreach t,$(UNIT_TBS),$(foreach c,$(CONFIGS),$(eval $(call UNIT_RULE,$(firstword \
  $(subst :, ,$(t))),$(lastword $(subst :, ,$(t))),$(c)))))
UNIT_BINS := $(foreach t,$(UNIT_TBS),$(foreach c,$(CONFIGS),$(call unit_bin,$(firstword \
  $(subst :, ,$(t))),$(lastword $(subst :, ,$(t))),$(c))))

# FPU unit-test vectors, with expected values from Berkeley SoftFloat (PyPI package softfloatpy,
# in a virtual environment of the build folder): one file per seed, written by one run.
VENV          := $(BUILD_DIR)/venv
FPU_VEC_SEEDS := 1 2 3
FPU_VEC_SEED_LIST := $(subst $(space),$(comma),$(strip $(FPU_VEC_SEEDS)))
FPU_VECTORS   := $(foreach s,$(FPU_VEC_SEEDS),$(BUILD_DIR)/unit/fpu/fpu_vectors_$(s).txt)
$(VENV)/bin/python:
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --no-cache-dir softfloatpy==1.2.3.post1
$(FPU_VECTORS) &: dv/unit/fpu/gen_vectors.py $(VENV)/bin/python
	@mkdir -p $(BUILD_DIR)/unit/fpu
	$(VENV)/bin/python dv/unit/fpu/gen_vectors.py --per-op 5000 \
	  --out '$(BUILD_DIR)/unit/fpu/fpu_vectors_{seed}.txt' --seeds $(FPU_VEC_SEED_LIST)

# ---------------------------------------------------------------------------------------------
# Targets
# ---------------------------------------------------------------------------------------------
.PHONY: lint elab test sim format clean
.SECONDARY:

PROG ?= $(BUILD_DIR)/sw/$(CONFIG)/alu_reg.elf
sim: $(call sim_bin,$(CONFIG)) $(PROG)
	$(call sim_bin,$(CONFIG)) $(SIM_ARGS) +elf=$(PROG) $(SIM_PLUSARGS)

test: $(foreach c,$(SIM_VARIANTS),$(call sim_bin,$(c))) $(TEST_ELFS) $(RANDOM_ELFS) $(UNIT_BINS) \
    $(FPU_VECTORS)
	$(PYTHON) dv/scripts/run_tests.py --build-dir $(BUILD_DIR) --list $(TESTS_LIST) \
	  --units $(UNIT_LIST) --random "$(RANDOM_STREAMS)" --qemu-kinds "$(RANDOM_KINDS_QEMU)" \
	  --min-compared $(MIN_COMPARED)

BENCH_PROGS := bench_fir bench_fir_rv32 bench_control irq_latency
.PHONY: bench
bench: $(call sim_bin,npu-control) \
    $(foreach p,$(BENCH_PROGS),$(BUILD_DIR)/sw/npu-control/$(p).elf)
	$(PYTHON) dv/scripts/bench.py --build-dir $(BUILD_DIR) --config npu-control

# ---------------------------------------------------------------------------------------------
# make coverage: Verilator line coverage (a point on every block and on every if/else and case
# arm, so it also gives branch coverage) and user coverage (the environment's covergroups,
# sampled only with OD_COVERAGE), one build per configuration at a low C++ optimization level
# with split output; every simulation of make test writes its data file; verilator_coverage
# merges them and dv/scripts/coverage.py reports lines, branches and cover points of rtl/
# with the exclusions of dv/tb/coverage_exclusions.txt. Not part of CI.
# ---------------------------------------------------------------------------------------------
COV_DIR    := $(BUILD_DIR)/cov
COV_VFLAGS := --binary --timing --assert -DOD_ASSERT_ON -DOD_COVERAGE -j 0 \
              --x-initial unique --x-assign unique --timescale 1ps/1ps lint/verilator.vlt \
              -CFLAGS "-O0 -std=c++17" --top-module od_tb_top --coverage-line --coverage-user \
              -Wno-UNOPTFLAT --output-split 20000 --output-split-cfuncs 2000
cov_bin = $(COV_DIR)/sim/$(1)/Vod_tb_top

define COV_RULE
$(call cov_bin,$(1)): $(RTL_DEPS) $(DV_DEPS) $(TB_CC) lint/verilator.vlt
	@mkdir -p $(COV_DIR)/sim/$(1)
	$(VERILATOR) $(COV_VFLAGS) -GCfgSel=$(cfg_sel_$(1)) $(RTL_INC) $(DV_INC) \
	  -f $(RTL_F) $(DV_SV) $(abspath $(TB_CC)) --Mdir $(COV_DIR)/sim/$(1) -o Vod_tb_top \
	  > $(COV_DIR)/sim/$(1)/build.log 2>&1 || (tail -40 $(COV_DIR)/sim/$(1)/build.log; false)
endef
$(foreach c,$(CONFIGS),$(eval $(call COV_RULE,$(c))))

.PHONY: coverage
coverage: $(foreach c,$(CONFIGS),$(call cov_bin,$(c))) $(TEST_ELFS) $(RANDOM_ELFS)
	rm -rf $(COV_DIR)/dat
	$(PYTHON) dv/scripts/run_tests.py --build-dir $(BUILD_DIR) --list $(TESTS_LIST) \
	  --random "$(RANDOM_STREAMS)" --sim-root $(COV_DIR)/sim --coverage-dir $(COV_DIR)/dat \
	  > $(COV_DIR)/run.log; echo $$? > $(COV_DIR)/run.status; tail -3 $(COV_DIR)/run.log
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat
	$(PYTHON) dv/scripts/coverage.py $(COV_DIR)/merged.dat \
	  --exclusions dv/tb/coverage_exclusions.txt --min 90 --info $(COV_DIR)/rtl.info
	@test "$$(cat $(COV_DIR)/run.status)" = 0 || \
	  { echo "coverage: a run failed or the runs did not finish ($(COV_DIR)/run.log)"; false; }

TOPS := $(foreach c,$(CONFIGS),$(top_$(c)))

lint: $(BUILD_DIR)/verible.flags
	@set -e; for top in $(TOPS); do \
	  echo "verilator --lint-only -Wall: $$top"; \
	  $(VERILATOR) --lint-only -Wall -DOD_ASSERT_ON lint/verilator.vlt $(RTL_INC) \
	    -f $(RTL_F) --top-module $$top; \
	  echo "slang: $$top"; \
	  slang -q -DOD_ASSERT_ON -Irtl/pkg -f $(RTL_F) --top $$top; \
	  echo "verilator --lint-only -Wall, slang: $$top with the ASAP7 RAM mapping"; \
	  $(VERILATOR) --lint-only -Wall -DOD_ASSERT_ON -DOD_TECH_ASAP7 lint/verilator.vlt \
	    $(RTL_INC) -f $(ASAP7_F) -f $(RTL_F) --top-module $$top; \
	  slang -q -DOD_ASSERT_ON -DOD_TECH_ASAP7 -Irtl/pkg -f $(ASAP7_F) -f $(RTL_F) --top $$top; \
	done
	@bad=0; for f in $(SV_FILES); do \
	  verible-verilog-format --flagfile=$(BUILD_DIR)/verible.flags --verify $$f > /dev/null 2>&1 \
	    || { echo "not in the project format: $$f"; bad=1; }; \
	done; test $$bad = 0 || { echo "verible format check failed: run make format"; false; }

$(BUILD_DIR)/verible.flags: lint/verible.format
	@mkdir -p $(@D)
	grep -v '^#' $< > $@

elab:
	@set -e; for top in $(TOPS); do sh dv/scripts/elab.sh $$top $(RTL_F) $(BUILD_DIR)/elab; done

format: $(BUILD_DIR)/verible.flags
	verible-verilog-format --flagfile=$(BUILD_DIR)/verible.flags --inplace $(SV_FILES)

clean:
	rm -rf $(BUILD_DIR)

# ---------------------------------------------------------------------------------------------
# make synth: npu-control through the stock OpenROAD flow's synthesis (Yosys, slang front end,
# TCMs on the ASAP7 RAM macros), then static timing at the slow corner (syn/timing.tcl) and the
# per-unit area and cell count (syn/summary.sh). Not part of CI.
# ---------------------------------------------------------------------------------------------
FLOW_HOME   ?= /opt/orfs/flow
SYN_DIR      = $(abspath $(BUILD_DIR))/syn
SYN_RESULTS  = $(SYN_DIR)/results/asap7/od_npu_control/base
SYN_REPORTS  = $(SYN_DIR)/reports/asap7/od_npu_control/base
SYN_FLOW     = env -u MAKEFLAGS -u MAKELEVEL TMPDIR=/tmp $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/flow.mk WORK_HOME=$(SYN_DIR) \
  OD_ROOT=$(CURDIR) OD_TOP=od_top OD_NICKNAME=od_npu_control \
  OD_VERILOG_FILES="$(addprefix $(CURDIR)/,$(shell sh syn/flist.sh $(RTL_F)))"

.PHONY: synth
synth:
	@mkdir -p $(SYN_DIR)
	$(SYN_FLOW) synth
	OD_LIBS="$$($(SYN_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  OD_ODB=$(SYN_RESULTS)/1_synth.odb OD_SDC=$(CURDIR)/syn/od_top.sdc \
	  openroad -no_splash -exit syn/timing.tcl > $(SYN_DIR)/timing.rpt
	sh syn/summary.sh $(SYN_REPORTS)/synth_stat.txt $(SYN_DIR)/timing.rpt

# ---------------------------------------------------------------------------------------------
# make formal: SymbiYosys proofs of the small control blocks (dv/formal/*.sby); every proof
# must end in PASS. Not yet part of CI.
# ---------------------------------------------------------------------------------------------
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
.PHONY: formal
formal:
	@mkdir -p $(BUILD_DIR)/formal
	@set -e; for p in $(FORMAL_PROOFS); do \
	  TMPDIR=/tmp sby -f -d $(BUILD_DIR)/formal/$$p dv/formal/$$p.sby \
	    > $(BUILD_DIR)/formal/$$p.log 2>&1 \
	    || { tail -20 $(BUILD_DIR)/formal/$$p.log; echo "formal: $$p did not pass"; exit 1; }; \
	  echo "formal: $$p PASS"; \
	done
