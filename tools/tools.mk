# SIMULATOR
# PARAMS are NAME=VALUE words and PLUSARGS +NAME=VALUE words. sim_build only
# elaborates, so that a build error can be told apart from a failing test.
SIM := poppy sim
SIM_FLAGS := --threads 1
SIM_ERROR_RE := ^(ERROR|FATAL):|^poppy: error|: error:
sim_build = $(SIM) --lint-only -f $1 --top $2 $(addprefix -G,$3)
sim_run = $(SIM) $(SIM_FLAGS) -f $1 --top $2 --seed $4 $(addprefix -G,$3) $5

# ELABORATION CHECK
# The chip rules refuse undriven and multiply driven nets and combinational loops,
# and --no-latches adds latches. --portable also judges logic that drives no
# output, which synthesis would drop unseen. Without the first two options the
# tool only elaborates.
ELAB_LINT := gatesyn lint
ELAB_LINT_FLAGS := --rules chip --no-latches --portable
# $5 lists trusted files (the macro models), read first and not judged.
elab_lint = $(ELAB_LINT) $(ELAB_LINT_FLAGS) $(addprefix --ours ,$5) $(addprefix -I,$4) -f $1 --top $2 $(addprefix -G,$3)

# SYNTHESIS, ROUTER AND EQUIVALENCE
SYNTH := gatesyn
PNR := laypnr
EQUIV := eqcheck

# SYNTHESIS RUN
# $(call synth_run,TOP,FILE-LIST,SDC,OUT-DIR,LIBS,LEFS,INCDIRS,DONT-USE[,STAGES-DIR]) writes the
# netlist, the reports and summary.txt into OUT-DIR, and with STAGES-DIR the hints of the
# equivalence checker. SYNTH_PARAMS holds NAME=VALUE words for the top's parameters, and
# SYNTH_KEEP names modules that keep their hierarchy and ports.
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_THREADS := 4
SYNTH_NOTE_RE := \[FLOW-04[0-2]\]
synth_run = $(SYNTH) $(SYNTH_SCRIPT) -top $1 -files $2 -sdc $3 -out $4 $(addprefix -lib ,$5) $(addprefix -lef ,$6) $(addprefix -include ,$7) $(foreach pattern,$8,-dont_use '$(pattern)') -threads $(SYNTH_THREADS) $(addprefix -param ,$(SYNTH_PARAMS)) $(addprefix -keep ,$(SYNTH_KEEP)) $(if $9,-stages $9)

# ROUTER
# The stock OpenROAD flow runs every step of the layout in the router.
PNR_EXE := $(or $(shell command -v $(PNR) 2> /dev/null),/usr/local/bin/$(PNR))

# EQUIVALENCE RUN
# $(call equiv_run,TOP,FILE-LIST,NETLIST,STAGES-DIR,OUT-DIR,LIBS,INCDIRS) proves NETLIST equal to
# the RTL of TOP at the parameters of SYNTH_PARAMS. Only the checker's exit 0 passes.
EQUIV_SCRIPT := tools/equiv.sh
EQUIV_THREADS := 4
EQUIV_BUDGET_S := 3600
equiv_run = $(EQUIV_SCRIPT) -top $1 -files $2 -netlist $3 -stages $4 -out $5 $(addprefix -lib ,$6) $(addprefix -include ,$7) $(addprefix -param ,$(SYNTH_PARAMS)) -threads $(EQUIV_THREADS) -budget $(EQUIV_BUDGET_S)

# GATE-LEVEL SIMULATION
# Netlists run in four states from X with the PDK's cell models, whose delays are left out.
GLS_FLAGS := --threads 1 -nospecify --timescale 1ns/1ps
gls_build = $(SIM) $(GLS_FLAGS) --lint-only -f $1 --top $2 $3
gls_run = $(SIM) $(GLS_FLAGS) -f $1 --top $2 --seed $3 $4
