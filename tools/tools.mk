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
# $(call synth_run,TOP,FILE-LIST,SDC,OUT-DIR,LIBS,LEFS,INCDIRS,DONT-USE) writes the netlist, the
# reports and summary.txt into OUT-DIR.
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_THREADS := 4
SYNTH_NOTE_RE := \[FLOW-04[0-2]\]
synth_run = $(SYNTH) $(SYNTH_SCRIPT) -top $1 -files $2 -sdc $3 -out $4 $(addprefix -lib ,$5) $(addprefix -lef ,$6) $(addprefix -include ,$7) $(foreach pattern,$8,-dont_use '$(pattern)') -threads $(SYNTH_THREADS)
