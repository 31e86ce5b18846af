# SymbiYosys proofs at the small build; every .sby here runs all its tasks
BUILD := $(abspath $(CURDIR)/../build/formal)
SBY   ?= sby
PROOFS := $(basename $(wildcard *.sby))

export TMPDIR := /tmp

.PHONY: formal clean $(PROOFS)

formal: $(PROOFS)

$(PROOFS):
	@mkdir -p $(BUILD)
	$(SBY) -f --prefix $(BUILD)/$@ $@.sby
	@for status in $(BUILD)/$@_*/status; do \
	  echo "$$status: $$(cat $$status)"; \
	  grep -q '^PASS' $$status || exit 1; \
	done

clean:
	rm -rf $(BUILD)
