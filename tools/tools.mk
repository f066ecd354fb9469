# simulator, synthesis and equivalence commands; the rest of the build is tool-neutral

SIM_BIN       ?= poppy
SYNTH_BIN     ?= gatesyn
EQUIV_BIN     ?= eqcheck

# {filelist} {top} {seed} {dpi} {plusargs} are filled in per test by dv/run_tests.py
# One thread per run, because runs go side by side in the job slots. With the default of one
# thread per core a two-die run took about half as much processor time again.
export SIM_RUN         = $(SIM_BIN) sim -f {filelist} --top {top} --seed {seed} -sv_lib {dpi} --threads 1 --build-threads 1 {plusargs}
export SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}
export SIM_TOOL        = $(SIM_BIN)

ELAB_RUN = $(SYNTH_BIN) lint --top rd2d_top --rules chip --no-latches -f rtl/rd2d.f
ELAB_RUN_BONDED = $(SYNTH_BIN) lint --top rd2d_top -G MODULES=2 --rules chip --no-latches -f rtl/rd2d.f
ELAB_TOOL = $(SYNTH_BIN)

# one unit of another file list: $(call ELAB_RUN_UNIT,module,filelist)
ELAB_RUN_UNIT = $(SYNTH_BIN) lint --top $(1) --rules chip --no-latches -f $(2)

# compile only, used to tell a mutant that does not build from one that is caught
export SIM_COMPILE = $(SIM_BIN) sim -f {filelist} --top {top} --lint-only
