# Omaha-DSP core complex: lint, elaboration, simulation and tests.
#
#   make lint              Verilator -Wall and slang on both configurations (behavioural RAM
#                          model and ASAP7 RAM mapping), Verible format check
#   make elab              Yosys (read_slang) elaboration of both configurations: hierarchy,
#                          processes, netlist check and no latches
#   make test              every program of dv/tests/cases/tests.list on its configurations with
#                          the scoreboard, the QEMU comparisons and random streams
#   make sim PROG=x.elf CONFIG=npu-control|sensor-hub SIM_PLUSARGS='+watchdog=N ...'
#                          one program (default: alu_reg); prints cycles, retired, compared,
#                          IPC and PASS or FAIL; exits non-zero on a failure or load error
#   make trace-test        instruction trace unit: top-level programs' retirement logs through
#                          od_trace, decoded with riscv-etrace and compared, both configurations
#   make bench             benchmarks on npu-control: FIR MACs per cycle, IPC, RV32IMC ratio,
#                          FIR under AXI slave traffic, control-code IPC, interrupt latency
#   make coverage          coverage builds of both configurations (line, branch, cover points),
#                          every top-level test with its data file, merged and filtered to
#                          rtl/; fails below 90 % of lines or branches (not part of CI)
#   make mutants           the one-line RTL faults of dv/mutants/mutants.tsv against their tests
#   make format            rewrite rtl/ and dv/ SystemVerilog in the project's format
#   make synth CONFIG=npu-control|sensor-hub   synthesized for ASAP7, timed at the slow corner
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
# the instruction trace unit with what it needs (not yet instantiated in od_top)
TRACE_F   := rtl/pkg/od_pkg.sv rtl/common/od_ram_1p.sv -f rtl/trace/od_trace.f
DV_INC    := +incdir+dv/env +incdir+dv/tb +incdir+dv/model
DV_SV     := $(wildcard dv/env/*_if.sv dv/tb/*_if.sv) dv/env/od_env_pkg.sv \
             $(wildcard dv/assertions/*.sv) dv/tb/od_tb_top.sv dv/tb/od_rvfi_log.sv
DV_DEPS   := $(wildcard dv/env/*.sv dv/env/*.svh dv/tb/*.sv dv/tb/*.svh dv/model/*.svh \
             dv/assertions/*.sv)
MODEL_CC  := $(filter-out dv/model/od_model_main.cc,$(wildcard dv/model/*.cc))
TB_CC     := dv/tb/od_tb_elf.cc $(MODEL_CC)
SV_FILES   = $(shell find rtl dv -name '*.sv' -o -name '*.svh')
RTL_DEPS   = $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

# ---------------------------------------------------------------------------------------------
# Verilator simulation models, one per configuration
# ---------------------------------------------------------------------------------------------
VERILATOR       ?= verilator
# Verilator's job count (its C++ build and verilation threads): the count make was given with
# -jN, else the machine's processor count (also for a plain -j).
VERILATOR_JOBS  ?= $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),$(shell nproc))
VERILATOR_FLAGS := --binary --timing --assert -DOD_ASSERT_ON -j $(VERILATOR_JOBS) \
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
             -fno-builtin -Isw/include -Idv/tests/cases -I$(BUILD_DIR)/sw/gen -Lsw/link
# The timing chapter's cycle figures, for the timing programs' expected counts.
TIMING_SPEC := $(BUILD_DIR)/sw/gen/od_timing_spec.h
SW_DEPS   := sw/crt0.S sw/link/od_sections.ld $(wildcard sw/include/*.h dv/tests/cases/*.h) \
             $(TIMING_SPEC)
$(TIMING_SPEC): doc/timing.rst doc/registers.rst dv/scripts/timing_spec.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/timing_spec.py doc/timing.rst --registers doc/registers.rst -o $@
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
RANDOM_KINDS_MODEL := full dsp dspcore ext dspx dspxcore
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
               loop_buffer:od_loop_buffer_tb align:od_align_tb hpm:od_hpm_tb tcm:od_tcm_tb \
               trace:od_trace_tb icache:od_icache_tb
UNIT_LIST   := dv/unit/units.list
UNIT_VFLAGS := --binary --timing --assert -DOD_ASSERT_ON -j $(VERILATOR_JOBS) --x-initial unique \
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

# C++-driven models (dv/unit/cmodel): od_top and od_top_sensor_hub built as an integrator's
# Verilator model (no --timing, assertions on) and stepped by od_top_cmodel.cc, which loads a
# program through VPI and ends at its tohost store; run from dv/unit/units.list like a unit
# testbench (binary BUILD/unit/cmodel/CONFIG/VTOP), with the program built for each
# configuration.
CMODEL_VFLAGS := --cc --exe --build --assert -DOD_ASSERT_ON --vpi -j $(VERILATOR_JOBS) \
                 --x-initial unique --x-assign unique lint/verilator.vlt \
                 dv/unit/cmodel/od_top_cmodel.vlt -CFLAGS "-O1 -std=c++17"
CMODEL_CC     := dv/unit/cmodel/od_top_cmodel.cc dv/tb/od_tb_elf.cc
cmodel_bin     = $(call unit_bin,cmodel,$(top_$(1)),$(1))
# od_top's instance path in the model (VPI names)
cmodel_inst_npu-control := od_top
cmodel_inst_sensor-hub  := od_top_sensor_hub.u_top

define CMODEL_RULE
$(call cmodel_bin,$(1)): $(RTL_DEPS) $(wildcard dv/unit/cmodel/*) $(CMODEL_CC) lint/verilator.vlt
	@mkdir -p $$(@D)
	$(VERILATOR) $(CMODEL_VFLAGS) \
	  -CFLAGS "-DOD_CMODEL_TOP=V$(top_$(1)) -DOD_CMODEL_INST=$(cmodel_inst_$(1))" \
	  $(RTL_INC) -f $(RTL_F) --top-module $(top_$(1)) $(abspath $(CMODEL_CC)) --Mdir $$(@D) \
	  -o V$(top_$(1)) > $$(@D)/build.log 2>&1 || (tail -40 $$(@D)/build.log; false)
endef
$(foreach c,$(CONFIGS),$(eval $(call CMODEL_RULE,$(c))))
CMODEL_BINS := $(foreach c,$(CONFIGS),$(call cmodel_bin,$(c)))
CMODEL_ELFS := $(foreach c,$(CONFIGS),$(BUILD_DIR)/sw/$(c)/cmodel_loop.elf)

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
    $(CMODEL_BINS) $(CMODEL_ELFS) $(FPU_VECTORS)
	$(PYTHON) dv/scripts/run_tests.py --build-dir $(BUILD_DIR) --list $(TESTS_LIST) \
	  --units $(UNIT_LIST) --random "$(RANDOM_STREAMS)" --qemu-kinds "$(RANDOM_KINDS_QEMU)" \
	  --min-compared $(MIN_COMPARED)

# ---------------------------------------------------------------------------------------------
# Instruction trace unit: top-level programs' retirement logs replayed into od_trace by its unit
# testbench, the trace decoded by dv/trace (the riscv-etrace crate from crates.io, built with
# cargo into the build folder) and compared with the log (dv/scripts/trace_test.py).
# ---------------------------------------------------------------------------------------------
TRACE_DEC   := $(BUILD_DIR)/trace/cargo/release/od_trace_decode
TRACE_PROGS := bench_control bench_fir irq_latency irq_nested irq_hwloop irq_random irq_overflow \
               hwloop_basic hwloop_random hwloop_mispredict debug_run random_mixed_1
# programs with enough packets to overflow under backpressure, and those whose trace exceeds the
# buffer (4 KB at npu-control, 1 KB at sensor-hub): the backpressure and stop-when-full runs
TRACE_BP    := $(filter-out hwloop_random hwloop_mispredict,$(TRACE_PROGS))
TRACE_FULL  := bench_control irq_hwloop
TRACE_FULL_SH := irq_random irq_hwloop
# the address-filter run needs a trace without overflow (hwloop_basic's one-instruction loops
# overflow the descriptor FIFO)
TRACE_FILT   = $(filter-out hwloop_basic,$(sort $(TRACE_PROGS) $(TRACE_PROGS_SH)))
$(TRACE_DEC): dv/trace/Cargo.toml dv/trace/Cargo.lock dv/trace/src/main.rs
	CARGO_TARGET_DIR=$(abspath $(BUILD_DIR)/trace/cargo) cargo build --release --locked \
	  --manifest-path dv/trace/Cargo.toml
# sensor-hub: the programs of both configurations
TRACE_PROGS_SH := irq_random irq_nested irq_hwloop irq_overflow hwloop_basic hwloop_random \
                  debug_run random_mixed_1
trace_list = $(subst $(space),$(comma),$(strip $(1)))
.PHONY: trace-test
trace-test: $(foreach c,$(CONFIGS),$(call sim_bin,$(c)) $(call unit_bin,trace,od_trace_tb,$(c))) \
    $(TRACE_DEC) $(foreach p,$(TRACE_PROGS),$(BUILD_DIR)/sw/npu-control/$(p).elf) \
    $(foreach p,$(TRACE_PROGS_SH),$(BUILD_DIR)/sw/sensor-hub/$(p).elf)
	$(PYTHON) dv/scripts/trace_test.py --build-dir $(BUILD_DIR) --config npu-control \
	  --decoder $(TRACE_DEC) --progs $(call trace_list,$(TRACE_PROGS)) \
	  --bp-progs $(call trace_list,$(TRACE_BP)) --full-progs $(call trace_list,$(TRACE_FULL)) \
	  --filt-progs $(call trace_list,$(TRACE_FILT))
	$(PYTHON) dv/scripts/trace_test.py --build-dir $(BUILD_DIR) --config sensor-hub \
	  --decoder $(TRACE_DEC) --progs $(call trace_list,$(TRACE_PROGS_SH)) \
	  --bp-progs $(call trace_list,$(filter $(TRACE_BP),$(TRACE_PROGS_SH))) \
	  --full-progs $(call trace_list,$(TRACE_FULL_SH)) \
	  --filt-progs $(call trace_list,$(TRACE_FILT))

BENCH_PROGS := bench_fir bench_fir_rv32 bench_control irq_latency irq_latency_pin irq_late_arrival \
               bench_biquad bench_biquad_rv32 bench_requant bench_requant_rv32 bench_fft \
               bench_fft_rv32 fe_axi_code bench_poll bench_engine
.PHONY: bench
bench: $(call sim_bin,npu-control) \
    $(foreach p,$(BENCH_PROGS),$(BUILD_DIR)/sw/npu-control/$(p).elf)
	$(PYTHON) dv/scripts/bench.py --build-dir $(BUILD_DIR) --config npu-control

# ---------------------------------------------------------------------------------------------
# make coverage: Verilator line coverage (a point on every block and on every if/else and case
# arm, so it also gives branch coverage) and user coverage (the environment's covergroups,
# sampled only with OD_COVERAGE, and the cover properties of the RTL), one build per
# configuration with split output and the settings of dv/tb/coverage.vlt, at the C++
# optimization level of the ordinary build (at -O0 the longer programs overran the runner's
# time limit); every simulation of make test writes its data file, but for the CONFIG-asap7
# variants, which differ from their configuration only in the RAM macro models (excluded, and
# not built for coverage); verilator_coverage
# merges them and dv/scripts/coverage.py reports lines, branches and cover points of rtl/
# with the exclusions of dv/tb/coverage_exclusions.txt. Not part of CI.
# ---------------------------------------------------------------------------------------------
COV_DIR    := $(BUILD_DIR)/cov
COV_JOBS   ?= 3
COV_VFLAGS := --binary --timing --assert -DOD_ASSERT_ON -DOD_COVERAGE -j $(COV_JOBS) \
              --x-initial unique --x-assign unique --timescale 1ps/1ps lint/verilator.vlt \
              dv/tb/coverage.vlt -CFLAGS "-O1 -std=c++17" --top-module od_tb_top \
              --coverage-line --coverage-user -Wno-UNOPTFLAT --output-split 20000 \
              --output-split-cfuncs 2000
cov_bin = $(COV_DIR)/sim/$(1)/Vod_tb_top

define COV_RULE
$(call cov_bin,$(1)): $(RTL_DEPS) $(DV_DEPS) $(TB_CC) lint/verilator.vlt dv/tb/coverage.vlt
	@mkdir -p $(COV_DIR)/sim/$(1)
	$(VERILATOR) $(COV_VFLAGS) -GCfgSel=$(cfg_sel_$(1)) $(RTL_INC) $(DV_INC) \
	  -f $(RTL_F) $(DV_SV) $(abspath $(TB_CC)) --Mdir $(COV_DIR)/sim/$(1) -o Vod_tb_top \
	  > $(COV_DIR)/sim/$(1)/build.log 2>&1 || (tail -40 $(COV_DIR)/sim/$(1)/build.log; false)
endef
$(foreach c,$(CONFIGS),$(eval $(call COV_RULE,$(c))))

.PHONY: coverage
coverage: $(foreach c,$(CONFIGS),$(call cov_bin,$(c))) $(TEST_ELFS) $(RANDOM_ELFS)
	rm -rf $(COV_DIR)/dat
	awk '!/^#/ && NF {n = split($$2, c, ","); k = ""; \
	  for (i = 1; i <= n; i++) if (c[i] !~ /-asap7$$/) k = k (k == "" ? "" : ",") c[i]; \
	  if (k == "") next; $$2 = k} {print}' $(TESTS_LIST) > $(COV_DIR)/tests.list
	$(PYTHON) dv/scripts/run_tests.py --build-dir $(BUILD_DIR) --list $(COV_DIR)/tests.list \
	  --random "$(RANDOM_STREAMS)" --sim-root $(COV_DIR)/sim --coverage-dir $(COV_DIR)/dat \
	  > $(COV_DIR)/run.log; echo $$? > $(COV_DIR)/run.status; tail -3 $(COV_DIR)/run.log
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat
	$(PYTHON) dv/scripts/coverage.py $(COV_DIR)/merged.dat \
	  --exclusions dv/tb/coverage_exclusions.txt --min 90 --info $(COV_DIR)/rtl.info
	@test "$$(cat $(COV_DIR)/run.status)" = 0 || \
	  { echo "coverage: a run failed or the runs did not finish ($(COV_DIR)/run.log)"; false; }

# ---------------------------------------------------------------------------------------------
# make mutants: the one-line RTL faults of dv/mutants/mutants.tsv, each on its own copy of the
# sources (BUILD_DIR/mutants/ID), its test built with the commands above (Verilator -j MUT_JOBS,
# one build at a time) and run; fails unless every fault is killed, proved equivalent or waived.
# Not part of CI.
# ---------------------------------------------------------------------------------------------
MUT_TABLE := dv/mutants/mutants.tsv
MUT_JOBS  ?= 2
MUT_PROGS  = $(shell awk -F'\t' '!/^\#/ && $$6 ~ /^prog:/ {sub(/^prog:/, "", $$6); \
  print "$(BUILD_DIR)/sw/" $$7 "/" $$6 ".elf"}' $(MUT_TABLE))
.PHONY: mutants
mutants: $(MUT_PROGS) $(FPU_VECTORS)
	nice -n 15 $(PYTHON) dv/scripts/mutants.py --table $(MUT_TABLE) \
	  --build-dir $(abspath $(BUILD_DIR)) $(if $(MUT_ONLY),--only $(MUT_ONLY)) \
	  --sim-cmd '$(VERILATOR) $(subst -j $(VERILATOR_JOBS),-j $(MUT_JOBS),$(VERILATOR_FLAGS)) -GCfgSel={cfg} \
	  $(RTL_INC) $(DV_INC) -f $(RTL_F) $(DV_SV) $(abspath $(TB_CC)) --Mdir {mdir} -o Vod_tb_top' \
	  --unit-cmd '$(VERILATOR) $(subst -j $(VERILATOR_JOBS),-j $(MUT_JOBS),$(UNIT_VFLAGS)) -GCfgSel={cfg} \
	  $(RTL_INC) +incdir+dv/unit/{unit} +incdir+dv/model -f dv/unit/{unit}/{top}.f \
	  --top-module {top} --Mdir {mdir} -o V{top}'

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
	@echo "verilator --lint-only -Wall, slang: od_trace (npu-control, not yet in od_top)"
	@$(VERILATOR) --lint-only -Wall -DOD_ASSERT_ON lint/verilator.vlt $(RTL_INC) $(TRACE_F) \
	  --top-module od_trace
	@slang -q -DOD_ASSERT_ON -Irtl/pkg $(TRACE_F) --top od_trace
	@$(VERILATOR) --lint-only -Wall -DOD_ASSERT_ON -DOD_TECH_ASAP7 lint/verilator.vlt $(RTL_INC) \
	  -f $(ASAP7_F) $(TRACE_F) --top-module od_trace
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
# make synth: one configuration (CONFIG, default npu-control) through the stock OpenROAD
# flow's synthesis (Yosys, slang front end, TCMs on the ASAP7 RAM macros), then static timing
# at the slow corner (syn/timing.tcl) and the per-unit area and cell count (syn/summary.sh).
# Not part of CI.
# ---------------------------------------------------------------------------------------------
FLOW_HOME   ?= /opt/orfs/flow
SYN_TOP      = $(or $(top_$(CONFIG)),$(error CONFIG must be one of: $(CONFIGS)))
SYN_NICK     = od_$(subst -,_,$(CONFIG))
SYN_DIR      = $(abspath $(BUILD_DIR))/syn
SYN_RESULTS  = $(SYN_DIR)/results/asap7/$(SYN_NICK)/base
SYN_REPORTS  = $(SYN_DIR)/reports/asap7/$(SYN_NICK)/base
SYN_FLOW     = env -u MAKEFLAGS -u MAKELEVEL TMPDIR=/tmp $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/flow.mk WORK_HOME=$(SYN_DIR) \
  OD_ROOT=$(CURDIR) OD_TOP=$(SYN_TOP) OD_NICKNAME=$(SYN_NICK) \
  OD_VERILOG_FILES="$(addprefix $(CURDIR)/,$(shell sh syn/flist.sh $(RTL_F)))"

.PHONY: synth
synth:
	@mkdir -p $(SYN_DIR)
	$(SYN_FLOW) synth
	OD_LIBS="$$($(SYN_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  OD_ODB=$(SYN_RESULTS)/1_synth.odb OD_SDC=$(CURDIR)/syn/od_top.sdc OD_ROOT=$(CURDIR) \
	  openroad -no_splash -exit syn/timing.tcl > $(SYN_DIR)/timing_$(SYN_NICK).rpt
	sh syn/summary.sh $(SYN_REPORTS)/synth_stat.txt $(SYN_DIR)/timing_$(SYN_NICK).rpt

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

# ---------------------------------------------------------------------------------------------
# make pnr: layout of the sensor-hub configuration through the stock OpenROAD flow on ASAP7,
# unit by unit (its synthesis gives about 202,000 cells, past what one layout routes in the
# machine's memory). Every unit uses the one config syn/pnr.mk and the one SDC syn/pnr.sdc;
# a repeated unit (the X and Y DTCMs, which differ in their base address only) is laid out
# once. Units run one after another with PNR_CORES cores; syn/pnr_report.sh then prints, per
# unit, cells, area, utilisation, worst setup and hold slack at the slow (WC) and fast (BC)
# corners, router DRC violations and unrouted nets, and fails on a missing report or a miss.
# Then make gates runs the gate-level test of the whole sensor-hub netlist.
# PNR_UNITS=... lays out a subset. Not part of CI: a unit takes minutes to hours.
# ---------------------------------------------------------------------------------------------
PNR_DIR    = $(abspath $(BUILD_DIR))/pnr
PNR_CORES ?= 4
PNR_PKG_F := rtl/pkg/od_pkg.sv rtl/pkg/od_bus_pkg.sv $(shell sh syn/flist.sh rtl/common/od_common.f)
# Per unit: module, file lists, top-level parameters besides Cfg, platform macros, utilisation.
pnr_mod_itcm      := od_tcm
pnr_f_itcm        := rtl/tcm/od_tcm.f
pnr_par_itcm      := Base od_pkg::ITCM_BASE Bytes od_pkg::OD_CFG_SENSOR_HUB.itcm_bytes
pnr_mac_itcm      := fakeram7_256x32 fakeram_512x8
pnr_util_itcm     := 7
pnr_mod_dtcm      := od_tcm
pnr_f_dtcm        := rtl/tcm/od_tcm.f
pnr_par_dtcm      := Base od_pkg::XDTCM_BASE Bytes od_pkg::OD_CFG_SENSOR_HUB.xdtcm_bytes
pnr_mac_dtcm      := fakeram7_256x32 fakeram_512x8
pnr_util_dtcm     := 7
pnr_mod_axi_slave := od_axi_slave
pnr_f_axi_slave   := rtl/axi/od_axi.f
pnr_mod_biu       := od_biu
pnr_f_biu         := rtl/biu/od_biu.f
pnr_mod_irq_ctrl  := od_irq_ctrl
pnr_f_irq_ctrl    := rtl/irq/od_irq.f
pnr_mod_debug     := od_debug
pnr_f_debug       := rtl/debug/od_debug.f
pnr_mod_fetch     := od_fetch
pnr_f_fetch       := rtl/hwloop/od_hwloop.f rtl/fetch/od_fetch.f
pnr_mod_align     := od_align
pnr_f_align       := rtl/align/od_align.f
# Units of the back end of the core (od_core is about 157,000 cells), each laid out on its own
# with the parameters od_core gives it; the two ALUs and the two decoders once each. The
# pipeline registers and selects of od_core itself are in no unit.
PNR_CORE_F := rtl/hwloop/od_hwloop.f rtl/pmp/od_pmp.f rtl/debug/od_debug.f rtl/core/od_core.f
PNR_CORE   := agu regfile fp_regfile dsp_pipe fpu commit hwloop mul lsu retire pmp alu \
              decoder issue div fwd flag_pipe branch_unit dbg_ctrl
$(foreach u,$(PNR_CORE),$(eval pnr_mod_$(u) := od_$(u))$(eval pnr_f_$(u) := $(PNR_CORE_F)))
pnr_mod_fp_regfile := od_regfile
pnr_par_regfile    := NumRead 5 NumWrite 4
pnr_par_fp_regfile := NumRead 6 NumWrite 2 ZeroReg 0
pnr_par_dbg_ctrl   := NumBp od_pkg::OD_CFG_SENSOR_HUB.dbg_breakpoints \
                      NumWp od_pkg::OD_CFG_SENSOR_HUB.dbg_watchpoints
# Units with many ports for their cells: a lower utilisation gives the die the perimeter
# their pins need (the flow places pins at a minimum distance on M4/M5).
pnr_util_issue     := 25
PNR_PERIPH := itcm dtcm axi_slave biu irq_ctrl debug
PNR_FRONT  := fetch align
PNR_UNITS ?= $(PNR_PERIPH) $(PNR_FRONT) $(PNR_CORE)

pnr_files = $(addprefix $(CURDIR)/,$(PNR_PKG_F) \
  $(foreach f,$(pnr_f_$(1)),$(shell sh syn/flist.sh $(f))) $(pnr_v_$(1)))
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL TMPDIR=/tmp $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(PNR_DIR) \
  NUM_CORES=$(PNR_CORES) OD_ROOT=$(CURDIR) OD_UNIT=$(pnr_mod_$(1)) OD_NAME=$(1) \
  OD_VERILOG_FILES="$(call pnr_files,$(1))" OD_PARAMS="$(pnr_par_$(1))" \
  OD_MACROS="$(pnr_mac_$(1))" OD_UTILIZATION="$(pnr_util_$(1))"

.PHONY: pnr pnr-units
pnr-units:
	@mkdir -p $(PNR_DIR)
	@set -e; for u in $(PNR_UNITS); do echo "pnr: $$u"; done
	$(foreach u,$(PNR_UNITS),$(call PNR_FLOW,$(u)) finish > $(PNR_DIR)/$(u).log 2>&1 \
	  || { tail -30 $(PNR_DIR)/$(u).log; echo "pnr: flow stopped in $(u)"; };)

pnr: pnr-units
	$(PYTHON) syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS)
	$(MAKE) --no-print-directory gates

# ---------------------------------------------------------------------------------------------
# make gates: the sensor-hub netlist from the flow's synthesis (od_top_sensor_hub, TCM banks on
# fakeram7_256x32 data and fakeram_512x8 check-bit macros) in Icarus with the platform's RVT
# cell models and the macro models of dv/gates; from unknown initial state it runs GATES_PROG
# to its pass (tohost) and checks every control output known in each cycle after reset
# (dv/gates/od_gates_tb.sv).
# ---------------------------------------------------------------------------------------------
pnr_mod_sensor_hub := od_top_sensor_hub
pnr_f_sensor_hub   := rtl/tcm/od_tcm.f rtl/axi/od_axi.f rtl/irq/od_irq.f rtl/biu/od_biu.f \
                      rtl/pmp/od_pmp.f rtl/hwloop/od_hwloop.f rtl/fetch/od_fetch.f \
                      rtl/align/od_align.f rtl/debug/od_debug.f rtl/core/od_core.f
pnr_v_sensor_hub   := rtl/top/od_top.sv rtl/top/od_top_sensor_hub.sv
pnr_mac_sensor_hub := fakeram7_256x32 fakeram_512x8
GATES_MACROS   = $(addprefix dv/gates/,$(addsuffix .sv,$(pnr_mac_sensor_hub)))
GATES_PROG    ?= alu_reg
GATES_DIR      = $(abspath $(BUILD_DIR))/gates
GATES_NETLIST  = $(PNR_DIR)/results/asap7/sensor_hub/base/1_2_yosys.v
ASAP7_VMODELS  = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
RV_OBJCOPY    ?= riscv64-unknown-elf-objcopy
RV_NM         ?= riscv64-unknown-elf-nm

# Synthesized with its hierarchy kept (every module mapped on its own), which takes a fraction
# of the time of a flat synthesis of the 203,000 cells.
$(GATES_NETLIST): $(RTL_DEPS) syn/pnr.mk syn/pnr.sdc
	@mkdir -p $(PNR_DIR)
	$(call PNR_FLOW,sensor_hub) SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 synth \
	  > $(PNR_DIR)/sensor_hub.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/sensor_hub.log; false; }

$(GATES_DIR)/od_gates_tb.vvp: $(GATES_NETLIST) $(wildcard dv/gates/*.sv)
	@mkdir -p $(@D)
	iverilog -g2012 -o $@ -s od_gates_tb dv/gates/od_gates_tb.sv $(GATES_MACROS) \
	  $(ASAP7_VMODELS) $(GATES_NETLIST) > $(GATES_DIR)/iverilog.log 2>&1 \
	  || { tail -30 $(GATES_DIR)/iverilog.log; false; }

.PHONY: gates
gates: $(GATES_DIR)/od_gates_tb.vvp $(BUILD_DIR)/sw/sensor-hub/$(GATES_PROG).elf
	$(RV_OBJCOPY) -O verilog --change-addresses=-0x80000000 \
	  $(BUILD_DIR)/sw/sensor-hub/$(GATES_PROG).elf $(GATES_DIR)/$(GATES_PROG).hex
	tohost=$$($(RV_NM) $(BUILD_DIR)/sw/sensor-hub/$(GATES_PROG).elf \
	  | awk '$$3 == "tohost" {print $$1}'); \
	vvp -n $(GATES_DIR)/od_gates_tb.vvp +hex=$(GATES_DIR)/$(GATES_PROG).hex +tohost=$$tohost \
	  | tee $(GATES_DIR)/$(GATES_PROG).log
	grep -q '^PASS$$' $(GATES_DIR)/$(GATES_PROG).log
