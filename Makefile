# raritan-d2d build: lint, elab, mutants, test, coverage and formal run in continuous integration

SHELL := /bin/bash
TOP   := rd2d_top
FLIST := rtl/rd2d.f
BUILD := build

# the crypto units, also linted and synthesized on their own
CRYPT_FLIST := rtl/rd2d_crypt.f
CRYPT_UNITS := rd2d_crypt_aes rd2d_crypt_expand rd2d_crypt_gfmul rd2d_crypt_powers rd2d_crypt_key \
	rd2d_crypt_ghash rd2d_crypt_tx rd2d_crypt_rx

# link-layer units linted with CRYPTO set
CRYPT_LINK_UNITS := rd2d_flit_tx rd2d_retry

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

.PHONY: all ci lint lint-verilator lint-verilator-bonded-crypto lint-slang test elab mutants coverage model clean

all: lint test elab

ci: lint elab mutants test coverage formal

lint: lint-verilator lint-verilator-bonded-crypto lint-slang

lint-verilator:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(FLIST)
	verilator --lint-only -Wall --top-module $(TOP) -DRD2D_MACROS rtl/lint.vlt -f $(FLIST) -f rtl/rd2d_macros.f
	verilator --lint-only -Wall --top-module $(TOP) -GMODULES=2 rtl/lint.vlt -f $(FLIST)
	verilator --lint-only -Wall --top-module $(TOP) -GCRYPTO=1 rtl/lint.vlt -f $(FLIST)
	$(foreach unit,$(CRYPT_UNITS),verilator --lint-only -Wall --top-module $(unit) rtl/lint.vlt -f $(CRYPT_FLIST) &&) true
	$(foreach unit,$(CRYPT_LINK_UNITS),verilator --lint-only -Wall --top-module $(unit) -GCRYPTO=1 rtl/lint.vlt -f $(FLIST) &&) true

# Verilator takes about half of its lint time on this one build, so continuous integration leaves
# it to make regress and has slang alone read it
lint-verilator-bonded-crypto:
	verilator --lint-only -Wall --top-module $(TOP) -GMODULES=2 -GCRYPTO=1 rtl/lint.vlt -f $(FLIST)

lint-slang:
	slang --top $(TOP) -f $(FLIST)
	slang --top $(TOP) -DRD2D_MACROS -f $(FLIST) -f rtl/rd2d_macros.f
	slang --top $(TOP) -G MODULES=2 -f $(FLIST)
	slang --top $(TOP) -G CRYPTO=1 -f $(FLIST)
	slang --top $(TOP) -G MODULES=2 -G CRYPTO=1 -f $(FLIST)
	$(foreach unit,$(CRYPT_UNITS),slang --top $(unit) -f $(CRYPT_FLIST) &&) true
	$(foreach unit,$(CRYPT_LINK_UNITS),slang --top $(unit) -G CRYPTO=1 -f $(FLIST) &&) true

test:
	python3 dv/run_tests.py $(TESTS)

elab:
	@mkdir -p $(BUILD)/elab
	@command -v $(ELAB_TOOL) >/dev/null || { echo "synthesis tool not found"; exit 1; }
	$(ELAB_RUN) > $(BUILD)/elab/elab.log 2>&1; status=$$?; cat $(BUILD)/elab/elab.log; \
	$(ELAB_RUN_BONDED) > $(BUILD)/elab/elab_bonded.log 2>&1 || status=1; cat $(BUILD)/elab/elab_bonded.log; \
	for unit in $(CRYPT_UNITS); do \
		$(call ELAB_RUN_UNIT,$$unit,$(CRYPT_FLIST)) > $(BUILD)/elab/$$unit.log 2>&1 || status=1; cat $(BUILD)/elab/$$unit.log; \
	done; exit $$status

# line and branch coverage of rtl/ and the cover points, from every test rebuilt with Verilator
coverage:
	python3 dv/coverage/run.py $(TESTS)

# deliberate test bugs, applied to copies of rtl/
mutants:
	python3 dv/mutants/run.py $(MUTANTS)

# slow-corner synthesis and timing of each unit and of both builds of the top, outside continuous
# integration; the bonded build's top and its parameterized units go to their own folder
SYNTH_UNITS := rd2d_regs rd2d_sideband rd2d_train_seq rd2d_clk_cal rd2d_eye_sweep rd2d_deskew \
	rd2d_lane_map rd2d_flit_tx rd2d_retry rd2d_flit_rx rd2d_proto
SYNTH_BONDED := rd2d_regs:MODULES=2 rd2d_train_seq:MODULES=2 rd2d_deskew:NUM_LANES=136 \
	rd2d_proto:STACKS=2 rd2d_bond_xbar:

.PHONY: synth synth-bonded synth-crypt synth-crypt-build synth-crypt-boxes
synth: synth-bonded
	@mkdir -p $(BUILD)/synth
	$(foreach unit,$(SYNTH_UNITS),$(call SYNTH_RUN,$(unit),syn/unit.sdc);)
	$(call SYNTH_RUN,$(TOP),syn/rd2d.sdc)
	cat $(BUILD)/synth/*.summary.txt

synth-bonded:
	@mkdir -p $(BUILD)/synth_bonded
	$(foreach pair,$(SYNTH_BONDED),SYNTH_PARAMS="$(word 2,$(subst :, ,$(pair)))" \
		DESIGN_NICKNAME=$(word 1,$(subst :, ,$(pair)))$(if $(word 2,$(subst :, ,$(pair))),_x128) \
		$(call SYNTH_RUN_IN,$(word 1,$(subst :, ,$(pair))),syn/unit.sdc,$(BUILD)/synth_bonded);)
	SYNTH_PARAMS="MODULES=2" $(call SYNTH_RUN_IN,$(TOP),syn/rd2d.sdc,$(BUILD)/synth_bonded)
	cat $(BUILD)/synth_bonded/*.summary.txt

# the units of the top's file list that take the crypto build's parameter, at CRYPTO of 1
SYNTH_CRYPT_BUILD := rd2d_train_seq rd2d_sideband rd2d_flit_tx rd2d_retry

# The send and receive units are millions of cells whole, so they are left out here. The send
# unit's own logic is synthesized with the cipher and GHASH units as black boxes.
CRYPT_SYNTH_UNITS := $(filter-out rd2d_crypt_tx rd2d_crypt_rx,$(CRYPT_UNITS))

synth-crypt: FLIST := $(CRYPT_FLIST)
synth-crypt: synth-crypt-build
	@mkdir -p $(BUILD)/synth_crypt
	$(foreach unit,$(CRYPT_SYNTH_UNITS),$(call SYNTH_RUN_IN,$(unit),syn/unit.sdc,$(BUILD)/synth_crypt);)
	cat $(BUILD)/synth_crypt/*.summary.txt

synth-crypt-build: FLIST := $(FLIST)
synth-crypt-build:
	@mkdir -p $(BUILD)/synth_crypt
	$(foreach unit,$(SYNTH_CRYPT_BUILD),SYNTH_PARAMS="CRYPTO=1" \
		$(call SYNTH_RUN_IN,$(unit),syn/unit.sdc,$(BUILD)/synth_crypt);)

synth-crypt-boxes: FLIST := $(CRYPT_FLIST)
synth-crypt-boxes:
	@mkdir -p $(BUILD)/synth_crypt_boxes
	SYNTH_BLACKBOXES="rd2d_crypt_aes rd2d_crypt_ghash" \
		$(call SYNTH_RUN_IN,rd2d_crypt_tx,syn/unit.sdc,$(BUILD)/synth_crypt_boxes)
	cat $(BUILD)/synth_crypt_boxes/*.summary.txt

# link-up over 200 seeded PHY models, outside continuous integration; make -jN or JOBS=N sets the parallel runs,
# and SWEEP_ARGS=--bonded sweeps the bonded build
SWEEP_JOBS = $(or $(JOBS),$(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),$(shell nproc))

.PHONY: sweep
sweep:
	python3 dv/sweep.py --jobs $(SWEEP_JOBS) $(SWEEP_ARGS)

# place and route of each unit at both corners, outside continuous integration; a unit named
# MODULE_x128 is laid out with the bonded build's parameters below, and one named MODULE_reduced
# at the smaller size below
PNR_PARAMS_rd2d_regs_x128 := MODULES=2
PNR_PARAMS_rd2d_train_seq_x128 := MODULES=2
PNR_PARAMS_rd2d_deskew_x128 := NUM_LANES=136
PNR_PARAMS_rd2d_proto_x128 := STACKS=2

# The key store holds both sides, four streams and two sets, which the crypto
# package fixes, so only the hash key's powers can shrink it.
PNR_PARAMS_rd2d_crypt_key_reduced := POWERS=2
# GHASH has a multiplier for each block of a flit, so its size follows the
# slots. Three slots make four blocks, a power of two as the sixteen of the
# full size are, so the power select is full as it is there.
PNR_PARAMS_rd2d_crypt_ghash_reduced := SLOTS=3

# the crypto units, the key and GHASH units at their reduced sizes
PNR_CRYPT_UNITS := rd2d_crypt_gfmul rd2d_crypt_aes rd2d_crypt_expand rd2d_crypt_powers rd2d_crypt_key_reduced \
	rd2d_crypt_ghash_reduced
PNR_UNITS ?= $(SYNTH_UNITS) rd2d_bond_xbar rd2d_regs_x128 rd2d_train_seq_x128 rd2d_deskew_x128 \
	rd2d_proto_x128 $(PNR_CRYPT_UNITS)
PNR_JOBS ?= 2

# the crypto units are synthesized and checked from their own file list
$(foreach step,synth equiv,$(addprefix $(BUILD)/pnr/,$(CRYPT_UNITS:%=%/$(step).done) \
	$(CRYPT_UNITS:%=%_reduced/$(step).done))): FLIST := $(CRYPT_FLIST)

.PHONY: pnr
pnr:
	@mkdir -p $(BUILD)/pnr
	-$(MAKE) -k -j$(PNR_JOBS) $(PNR_UNITS:%=$(BUILD)/pnr/%/equiv.done)
	python3 syn/pnr/check_reports.py $(BUILD)/pnr $(PNR_UNITS)

# synthesized top in one top-level test, and its reset from unknown state
.PHONY: gate xstart
gate: $(BUILD)/gate/rd2d_top.v
	python3 dv/run_tests.py --list dv/gate/tests.txt --out $(BUILD)/gate/test --timeout 7200 --wall-timeout 21600 gate_top_linkup

xstart: $(BUILD)/gate/rd2d_top.v
	python3 dv/run_tests.py --list dv/gate/tests.txt --out $(BUILD)/gate/test xstart

# protocol models, outside continuous integration
MODELS := $(wildcard model/*.m)

model: $(MODELS:model/%.m=$(BUILD)/model/%.done)

$(BUILD)/model/%.done: model/%.m
	@mkdir -p $(BUILD)/model
	@command -v rumur >/dev/null || { echo "rumur not found, the models cannot run (Debian package rumur)"; exit 1; }
	rumur $< --output $(BUILD)/model/$*.c
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout 300 $(BUILD)/model/$* | tee $(BUILD)/model/$*.log
	grep -q "No error found" $(BUILD)/model/$*.log
	touch $@

# proofs at small sizes, run side by side, each in its own folder with its log beside it
PROOFS := $(wildcard formal/*.sby)

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@for proof in $(PROOFS); do \
		name=$$(basename $$proof .sby); \
		rm -f $(BUILD)/formal/$$name.rc; \
		( sby -f $$proof --prefix $(BUILD)/formal/$$name > $(BUILD)/formal/$$name.log 2>&1; \
		  echo $$? > $(BUILD)/formal/$$name.rc ) & \
	done; wait; \
	status=0; for proof in $(PROOFS); do \
		name=$$(basename $$proof .sby); \
		if [ "$$(cat $(BUILD)/formal/$$name.rc 2>/dev/null)" = 0 ]; then \
			echo "PASS $$name"; \
		else \
			echo "FAIL $$name, see $(BUILD)/formal/$$name.log"; status=1; \
		fi; \
	done; exit $$status

clean:
	rm -rf $(BUILD)

# One proof on its own, so that continuous integration can schedule the proofs with its other
# steps. The tasks of a proof run one after another, each in its own folder, because a task
# that waits for a job slot already counts that wait against its time-out.

proof-%: formal/%.sby
	@mkdir -p $(BUILD)/formal
	sby --sequential -f $< --prefix $(BUILD)/formal/$*

# the continuous-integration subsets, marked in dv/tests.txt, and the mutant rows that a test must catch
.PHONY: ci-test ci-coverage ci-mutants
ci-test:
	python3 dv/run_tests.py --ci $(TESTS)

ci-coverage:
	python3 dv/coverage/run.py --ci $(TESTS)

ci-mutants:
	python3 dv/mutants/run.py --ci $(MUTANTS)

# Continuous integration and the full regression run their steps side by side under one make
# jobserver, so that the steps and the tests inside them share nproc job slots.
# The steps start longest first. The coverage bench builds and Verilator lint are long serial
# jobs, so they start at once and the short jobs of the other steps fill the slots around them.
PROOFS_FIRST := rd2d_lane_map rd2d_credit rd2d_retry
PROOF_NAMES := $(PROOFS:formal/%.sby=%)
PROOF_ORDER := $(filter $(PROOF_NAMES),$(PROOFS_FIRST)) $(filter-out $(PROOFS_FIRST),$(PROOF_NAMES))
CI_STEPS := ci-coverage lint-verilator ci-test ci-mutants $(PROOF_ORDER:%=proof-%) lint-slang elab
REGRESS_STEPS := coverage lint-verilator-bonded-crypto test mutants

.PHONY: ci-steps regress-steps regress
ci-steps: $(CI_STEPS:%=step-%)
regress-steps: $(REGRESS_STEPS:%=step-%)

regress:
	bash .ci/run regress

step-%:
	@mkdir -p $(BUILD)/steps; start=$$SECONDS; \
	if $(MAKE) --no-print-directory $* > $(BUILD)/steps/$*.log 2>&1; then verdict=PASS; else verdict=FAIL; fi; \
	echo "$$verdict $* ($$((SECONDS - start)) s)" | tee $(BUILD)/steps/$*.result
