# Formal proofs. Each task runs from its proof folder under a time limit and leaves a result
# line; the summary fails on any line that is not a PASS, so a failed, undecided, errored or
# timed-out proof, or a missing tool, fails the target.

FORMAL_BUILD := $(abspath $(BUILD))/formal
# rdo/core_cover took 597 s with every proof running at once beside other work, so the
# limit leaves twice the room
FORMAL_TIME_LIMIT ?= 1200

FORMAL_TASKS := \
	fifo/prove fifo/cover \
	port_dec/prove port_dec/exclude_start_drain port_dec/cover \
	nbr/prove nbr/cover \
	ctx/prove ctx/cover \
	axi/prove axi/cover \
	arith_wr/dec arith_wr/enc arith_wr/dec_cover arith_wr/enc_cover \
	rdo/roles rdo/reads rdo/core_cover rdo/port rdo/port_cover

FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .res,$(FORMAL_TASKS)))

.PHONY: formal formal-force

formal: $(FORMAL_RESULTS)
	@cat $^
	@! grep -qv '^PASS ' $^

# abc can hang when TERM is unset and TMPDIR is long, so the proofs run with TMPDIR=/tmp
$(FORMAL_BUILD)/%.res: formal-force
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	  ( cd formal/$(*D) && TMPDIR=/tmp timeout $(FORMAL_TIME_LIMIT) \
	    sby -f $(notdir $(*D)).sby $(*F) -d $(@D)/run_$(*F) ) > $(@:.res=.log) 2>&1; \
	  status=$$?; secs=$$(( $$(date +%s) - start )); \
	  done_line=$$(grep -o 'DONE (.*' $(@:.res=.log) | tail -1); \
	  if [ $$status -eq 0 ] && [ "$$done_line" = "DONE (PASS, rc=0)" ]; then \
	    echo "PASS $* ($$secs s)" > $@; \
	  elif [ $$status -eq 124 ]; then \
	    echo "FAIL $*: timed out after $(FORMAL_TIME_LIMIT) s" > $@; \
	  else \
	    echo "FAIL $*: $${done_line:-no result, exit status $$status} ($$secs s)" > $@; \
	  fi; cat $@
