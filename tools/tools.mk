# tool commands used by the Makefile

SIM_TOOL ?= poppy
SYNTH_TOOL ?= gatesyn
VERILATOR ?= verilator
SLANG ?= slang

# unit benches
# $(call SIM_RUN,top,modules with a random start state,seed) followed by files, -G and plusargs
SIM_RUN = $(SIM_TOOL) sim --top $(1) --seed $(3) --two-state=random:$(3) \
  $(foreach module,$(2),--two-state-module $(module))

# unit benches in four states, where unknown values must show
# $(call SIM_PLAIN,top,seed) followed by files, -G and plusargs
SIM_PLAIN = $(SIM_TOOL) sim --top $(1) --seed $(2)

# top-level runs, filled in per case by dv/run_top.py, on TOP_SIM_THREADS threads when given
TOP_SIM_THREADS ?=
TOP_SIM_BUILD =
TOP_SIM_RUN = $(SIM_TOOL) sim -F rtl/bnt.f -f dv/tb/tb.f --top tb_top \
  --seed {seed} --two-state=random:{seed} --two-state-module bnt_top \
  $(if $(TOP_SIM_THREADS),--threads $(TOP_SIM_THREADS)) \
  --cache {build} {params} +script={script} +max_cycles={max_cycles}

TOP_VLT_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -O2 \
  --x-assign unique --x-initial unique -F rtl/bnt.f -f dv/tb/tb.f \
  --top-module tb_top {params} -Mdir {build} -o Vtb_top
TOP_VLT_RUN = {build}/Vtb_top +verilator+seed+{seed} +verilator+rand+reset+2 \
  +script={script} +max_cycles={max_cycles}

# long runs: a threaded build, one per thread count, since the thread count is fixed at build time
VLT_THREADS ?= 4
VLT_BUILD_JOBS ?= 2
TOP_VLT_LONG_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -O3 --threads $(VLT_THREADS) \
  --x-assign unique --x-initial unique -F rtl/bnt.f -f dv/tb/tb.f \
  --top-module tb_top {params} -Mdir {build} -o Vtb_top -j $(VLT_BUILD_JOBS)
TOP_VLT_LONG_RUN = $(TOP_VLT_RUN)

# lint
# lint of one unit, with its top named by the target
LINT_VERILATOR_UNIT = $(VERILATOR) --lint-only -Wall
LINT_SLANG_UNIT = $(SLANG) -Wextra -Werror
LINT_VERILATOR = $(LINT_VERILATOR_UNIT) --top-module bnt_top
LINT_SLANG = $(LINT_SLANG_UNIT) --top bnt_top
# macro ports are declared in $(ELAB_MACROS), read as trusted black boxes
ELAB_LINT = $(SYNTH_TOOL) lint --top bnt_top --rules chip --no-latches \
  --empty-blackboxes --ours $(ELAB_MACROS)

# synthesis, settings passed as SYNTH_* variables in the environment
SYNTH = $(SYNTH_TOOL) tools/synth.tcl

# a compile error in a simulation log, which makes a mutant no kill
SIM_COMPILE_ERROR = ^\S+\.s?vh?:[0-9]+: error: 

# equivalence of a netlist with its rtl
# $(EQUIV) netlist folder, with the block's SYNTH_* and EQUIV_* settings in the environment
EQUIV = tools/equiv.sh

# gate-level runs of $(GLS_NETLIST) from unknown values, cell models without timing
GLS_SIM_RUN = $(SIM_TOOL) sim -nospecify +define+BNT_NETLIST $(GLS_NETLIST) $(ASAP7_CELL_MODELS) \
  -F dv/macros/macros.f -f dv/tb/tb.f --top tb_top --seed {seed} --cache {build} {params} \
  +script={script} +max_cycles={max_cycles}

# lint and design rule check of a named top, $(call LINT_VERILATOR_TOP,top) and so on
LINT_VERILATOR_TOP = $(LINT_VERILATOR_UNIT) --top-module $(1)
LINT_SLANG_TOP = $(LINT_SLANG_UNIT) --top $(1)
ELAB_LINT_TOP = $(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches \
  --empty-blackboxes --ours $(ELAB_MACROS)

# MSM engine's top level, filled in per case by dv/run_top.py
MSM_TOP_SIM_RUN = $(SIM_TOOL) sim -F rtl/msm.f -f dv/msm/tb/tb.f --top tb_msm_top \
  --seed {seed} --two-state=random:{seed} --two-state-module bnt_msm_top --threads 1 \
  --cache {build} {params} +script={script} +max_cycles={max_cycles}

MSM_TOP_VLT_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -O2 \
  --x-assign unique --x-initial unique -F rtl/msm.f -f dv/msm/tb/tb.f \
  --top-module tb_msm_top {params} -Mdir {build} -o Vtb_msm_top
# A failed assertion is printed and the run goes on with exit code 0, so that every check is
# reported and the coverage data is written. The case fails on a log line that VLT_ERROR_LINE
# matches, which the runner is given as --error-line.
MSM_TOP_VLT_RUN = {build}/Vtb_msm_top +verilator+seed+{seed} +verilator+rand+reset+2 \
  +verilator+error+limit+100 +script={script} +max_cycles={max_cycles}
# an error message of a Verilator run, after the time of an assertion
VLT_ERROR_LINE = ^(\[[0-9]+\] )?%Error
SYNTH_REPORT = $(PYTHON) tools/synth_report.py

# gate-level runs of the MSM engine's $(GLS_NETLIST), as for the NTT engine
MSM_GLS_SIM_RUN = $(SIM_TOOL) sim -nospecify +define+BNT_NETLIST $(GLS_NETLIST) $(ASAP7_CELL_MODELS) \
  -F dv/macros/macros.f -f dv/msm/tb/tb.f --top tb_msm_top --seed {seed} --cache {build} {params} \
  +script={script} +max_cycles={max_cycles}

# MSM engine's unit benches under Verilator, followed by files, top, -G and -Mdir, and their runs
MSM_UNIT_VLT_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -O1 --x-assign unique \
  --x-initial unique
MSM_UNIT_VLT_RUN = +verilator+seed+$(SEED) +verilator+rand+reset+2
