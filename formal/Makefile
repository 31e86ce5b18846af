# SymbiYosys proofs at the small build; every .sby here runs all its tasks
BUILD := $(abspath $(CURDIR)/../build/formal)
SBY   ?= sby
PROOFS := $(basename $(wildcard *.sby))

export TMPDIR := /tmp

# Mutants proved equivalent to the design: each is applied to a copy of rtl/ and mitered against
# it from reset in the enclosing module given here (the mutated module alone where that suffices).
# M42 on its own module is the control, a mutant whose miter must fail.
EQUIV_TOP_M42    := scv_fft_blank
EQUIV_EXPECT_M42 := 0
EQUIV_TOP_M50    := scv_ctrl_loops
EQUIV     := M42 M50
TABLE     := ../dv/mutants.tsv
ABC_LIMIT ?= 1800

.PHONY: formal equiv clean $(PROOFS) $(addprefix equiv-,$(EQUIV))

formal: $(PROOFS) equiv

equiv: $(addprefix equiv-,$(EQUIV))

# ABC's dprove runs induction over signal correspondence, then PDR. Status 1 is a proof,
# 0 a counterexample, and anything else, a time-out included, is undecided and fails.
$(addprefix equiv-,$(EQUIV)): equiv-%:
	@mkdir -p $(BUILD)/equiv
	python3 ../scripts/mutants.py apply --table $(TABLE) --into $(BUILD)/equiv/$* $*
	yosys -q -l $(BUILD)/equiv/$*.yosys.log -p "tcl scv_equiv.tcl \
	  $$(awk -F'\t' '$$1 == "$*" {print $$2}' $(TABLE)) $(EQUIV_TOP_$*) \
	  $$(awk -F'\t' '$$1 == "$*" {n = split($$4, p, "/"); sub(/\.sv$$/, "", p[n]); print p[n]}' $(TABLE)) \
	  ../rtl $(BUILD)/equiv/$*/rtl $(BUILD)/equiv/$*.aig" > /dev/null
	timeout $(ABC_LIMIT) yosys-abc -c "read_aiger $(BUILD)/equiv/$*.aig; dprove; print_status" \
	  > $(BUILD)/equiv/$*.abc.log || true
	@status=$$(grep -m1 '^Status = ' $(BUILD)/equiv/$*.abc.log); \
	echo "$*: $${status:-no status (undecided)}, expected Status = $(or $(EQUIV_EXPECT_$*),1)"; \
	case "$$status" in "Status = $(or $(EQUIV_EXPECT_$*),1) "*) ;; *) exit 1 ;; esac

$(PROOFS):
	@mkdir -p $(BUILD)
	$(SBY) -f --prefix $(BUILD)/$@ $@.sby
	@for status in $(BUILD)/$@_*/status; do \
	  echo "$$status: $$(cat $$status)"; \
	  grep -q '^PASS' $$status || exit 1; \
	done

clean:
	rm -rf $(BUILD)
