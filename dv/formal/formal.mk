# ============================================================================
# formal.mk : SymbiYosys proofs at small sizes
# ============================================================================

FORMAL_BUILD   ?= build/formal
FORMAL_DIR     := dv/formal/sby
FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 1200

# One proof per file: <sby name>
FORMAL_PROOFS  := jx_fifo jx_slot_timer jx_matcher jx_copy_sel jx_copy_sel_tail jx_mid_buf jx_ibm jx_reseq

.PHONY: formal formal-list

formal-list:
	@echo $(FORMAL_PROOFS)

# A proof passes only when SymbiYosys reports PASS. A failure, an error, an
# unknown result or the timeout all count as failed.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  'cd $(FORMAL_DIR) && start=$$(date +%s) && \
	   TMPDIR=/tmp TERM=xterm timeout $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/$(FORMAL_BUILD)/{} {}.sby \
	     > $(CURDIR)/$(FORMAL_BUILD)/{}.log 2>&1; rc=$$?; \
	   secs=$$(( $$(date +%s) - start )); \
	   if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(CURDIR)/$(FORMAL_BUILD)/{}.log; then \
	     echo "PASS {} ($${secs} s)"; else echo "FAIL {} (exit $$rc, $${secs} s)"; fi' \
	  | tee $(FORMAL_BUILD)/summary.txt
	@pass=$$(grep -c '^PASS' $(FORMAL_BUILD)/summary.txt); \
	 fail=$$(grep -c '^FAIL' $(FORMAL_BUILD)/summary.txt); \
	 miss=$$(( $(words $(FORMAL_PROOFS)) - pass - fail )); \
	 fail=$$(( fail + miss )); \
	 echo "$$pass passed, $$fail failed"; test $$fail -eq 0
