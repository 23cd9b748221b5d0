# Formal proofs

FORMAL_SBY := $(shell find dv/formal -name '*.sby' | sort)
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TIME_LIMIT ?= 1800

.PHONY: formal

# Each default task of each file runs on its own, so every result is printed.
# A bounded task (bmc or cover) must state its depth, because the default
# depth of sby would otherwise hide how far the proof goes.
formal:
	@if [[ -z "$(FORMAL_SBY)" ]]; then echo "formal: no .sby file under dv/formal"; echo "0 passed, 1 failed"; exit 1; fi
	@mkdir -p $(FORMAL_DIR)
	@passed=0; failed=0; \
	for file in $(FORMAL_SBY); do \
	  folder=$$(dirname $$file); \
	  base=$$(basename $$file .sby); \
	  tasks=$$(cd $$folder && sby --dumpdefaults $$base.sby); \
	  for task in $${tasks:-.}; do \
	    task_arg=$${task#.}; \
	    label=$$file$${task_arg:+ $$task_arg}; \
	    work=$(abspath $(FORMAL_DIR))/$${folder#dv/formal/}/$$base$${task_arg:+_$$task_arg}; \
	    config=$$(cd $$folder && sby --dumpcfg $$base.sby $$task_arg); \
	    mode=$$(awk '$$1 == "mode" {print $$2}' <<<"$$config"); \
	    depth=$$(awk '$$1 == "depth" {print $$2}' <<<"$$config"); \
	    if [[ $$mode == prove ]]; then \
	      bound=", unbounded$${depth:+, induction depth $$depth}"; \
	    else \
	      bound=", depth $$depth"; \
	    fi; \
	    if [[ $$mode != prove && -z $$depth ]]; then \
	      echo "FAIL   $$label ($$mode states no depth)"; failed=$$((failed + 1)); continue; \
	    fi; \
	    echo "formal: $$label ($$mode$$bound), log $$work/logfile.txt"; \
	    mkdir -p $$(dirname $$work); \
	    start=$$(date +%s); \
	    (cd $$folder && TMPDIR=/tmp timeout $(FORMAL_TIME_LIMIT) sby -f -d $$work $$base.sby $$task_arg >/dev/null 2>&1); \
	    code=$$?; \
	    status=$$(awk '{print $$1}' $$work/status 2>/dev/null); \
	    ((code == 124)) && status="no result within $(FORMAL_TIME_LIMIT) s"; \
	    [[ -z $$status ]] && status="sby exit status $$code"; \
	    elapsed=$$(( $$(date +%s) - start )); \
	    if [[ $$status == PASS ]]; then \
	      echo "PASS   $$label ($$mode$$bound, $$elapsed s)"; passed=$$((passed + 1)); \
	    else \
	      echo "FAIL   $$label ($$mode$$bound, $$status, $$elapsed s)"; failed=$$((failed + 1)); \
	      tail -n 15 $$work/logfile.txt 2>/dev/null | sed 's/^/    /'; \
	    fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	((failed == 0 && passed > 0))
