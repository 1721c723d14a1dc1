# Murphi models of the coherence protocol and the slice pipeline (make model)

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_THREADS ?= 2
MODEL_TIME_LIMIT ?= 300
MODEL_BUILD := $(BUILD_DIR)/model

# Checked cuts. Each is a copy of its model with the constants given.
MODEL_RUNS := msg_agents msg_io_write msg_io_read msg_timeout msg_late msg_silent pipe

msg_agents_SRC := model/csw_msg.m
msg_agents_SET :=
msg_io_write_SRC := model/csw_msg.m
msg_io_write_SET := IO_LINES=1 AGENT1_FIRST=2 IO_READS=false
msg_io_read_SRC := model/csw_msg.m
msg_io_read_SET := IO_LINES=1 AGENT1_FIRST=1 IO_WRITES=false
msg_timeout_SRC := model/csw_msg.m
msg_timeout_SET := TIMEOUTS=true OWN_LINES=0 GEN_TAGS=true AGENT1_FIRST=1
msg_late_SRC := model/csw_msg.m
msg_late_SET := TIMEOUTS=true OWN_LINES=0 GEN_TAGS=true AGENT1_FIRST=1 LATE_ANSWERS=true
msg_silent_SRC := model/csw_msg.m
msg_silent_SET := SILENT_HOME=true AGENT1_FIRST=1
pipe_SRC := model/csw_pipe.m
pipe_SET :=

# Counterexamples. Each copy drops one rule of the specification and must
# fail with the given message, so the models are known to see the fault.
# cex_keep and cex_lookup no longer fail since snoop answers are held until
# counted (doc/coherence.rst, Counterexamples), so they are kept here but not run.
MODEL_CEX := cex_park cex_complete cex_link cex_tag cex_late_snoop cex_silent_order \
  cex_pipe_set cex_pipe_tracker cex_pipe_pending

cex_park_SRC := model/csw_msg.m
cex_park_SET := IO_LINES=1 AGENT1_FIRST=2 IO_READS=false PARK_AFTER_OWN_SNOOP=false
cex_park_EXPECT := agents hold the last written value
cex_complete_SRC := model/csw_msg.m
cex_complete_SET := COMPLETE_AT_TX=false
cex_complete_EXPECT := every held line has its sharer bit
cex_link_SRC := model/csw_msg.m
cex_link_SET := LINK_ON_RELEASE=false
cex_link_EXPECT := deadlock
cex_keep_SRC := model/csw_msg.m
cex_keep_SET := IO_LINES=1 AGENT1_FIRST=2 IO_WRITES=false KEEP_MASK=false
cex_keep_EXPECT := every held line has its sharer bit
cex_lookup_SRC := model/csw_msg.m
cex_lookup_SET := IO_LINES=1 AGENT1_FIRST=2 IO_WRITES=false LOOKUP_WAITS_OWN_RSP=false
cex_lookup_EXPECT := every held line has its sharer bit
cex_tag_SRC := model/csw_msg.m
cex_tag_SET := TIMEOUTS=true OWN_LINES=0 GEN_TAGS=true AGENT1_FIRST=1 LATE_ANSWERS=true TAG_CHECK=false
cex_tag_EXPECT := snoop response the home does not expect
cex_late_snoop_SRC := model/csw_msg.m
cex_late_snoop_SET := SILENT_HOME=true AGENT1_FIRST=2 OWN_LINES=0 SNOOP_TXN_MATCH=false
cex_late_snoop_EXPECT := deadlock
cex_silent_order_SRC := model/csw_msg.m
cex_silent_order_SET := SILENT_HOME=true AGENT1_FIRST=1 SWITCH_ERR_FIRST=false
cex_silent_order_EXPECT := every held line has its sharer bit
cex_pipe_set_SRC := model/csw_pipe.m
cex_pipe_set_SET := SAME_SET_WAIT=false
cex_pipe_set_EXPECT := row changed between read and decide
cex_pipe_tracker_SRC := model/csw_pipe.m
cex_pipe_tracker_SET := TRACKER_AT_DECIDE=false
cex_pipe_tracker_EXPECT := tracker entry allocated twice
cex_pipe_pending_SRC := model/csw_pipe.m
cex_pipe_pending_SET := NUM_PEND=1 PEND_RESERVE=false
cex_pipe_pending_EXPECT := pending table overflow

# $(1): run name, $(2): pass or fail. Runs one verifier and appends one
# line to the summary.
define model_one
	@set -eu; \
	name=$(1); dir=$(MODEL_BUILD); src=$($(1)_SRC); \
	cp "$$src" "$$dir/$$name.m"; \
	for kv in $($(1)_SET); do \
	  key=$${kv%%=*}; value=$${kv#*=}; \
	  grep -q "^  $$key *: " "$$dir/$$name.m" || { echo "model $$name: no constant $$key in $$src"; exit 1; }; \
	  sed -i "s/^\(  $$key *: \).*;/\1$$value;/" "$$dir/$$name.m"; \
	done; \
	$(RUMUR) --quiet --threads $(MODEL_THREADS) --output "$$dir/$$name.c" "$$dir/$$name.m"; \
	$(MODEL_CC) -O2 -mcx16 -o "$$dir/$$name" "$$dir/$$name.c" -lpthread; \
	status=0; \
	timeout $(MODEL_TIME_LIMIT) "$$dir/$$name" --color=off > "$$dir/$$name.out" 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then echo "model $$name: did not finish in $(MODEL_TIME_LIMIT) s"; exit 1; fi; \
	space=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$$dir/$$name.out" | tail -n 1 | sed 's/^[[:space:]]*//'); \
	if [ -z "$$space" ]; then echo "model $$name: no state count in its output"; exit 1; fi; \
	if [ "$(2)" = pass ]; then \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' "$$dir/$$name.out"; then \
	    echo "model $$name: FAILED, see $$dir/$$name.out"; exit 1; \
	  fi; \
	  if grep -q 'not hit' "$$dir/$$name.out"; then \
	    echo "model $$name: cover not hit, see $$dir/$$name.out"; exit 1; \
	  fi; \
	else \
	  if [ $$status -eq 0 ] || ! grep -qF '$($(1)_EXPECT)' "$$dir/$$name.out"; then \
	    echo "model $$name: expected failure '$($(1)_EXPECT)' not found"; exit 1; \
	  fi; \
	fi; \
	echo "$$name: $$space" | tee -a "$$dir/summary.txt"

endef

.PHONY: model
model:
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@rm -f $(MODEL_BUILD)/summary.txt
	$(foreach run,$(MODEL_RUNS),$(call model_one,$(run),pass))
	$(foreach run,$(MODEL_CEX),$(call model_one,$(run),fail))
	@echo "model: all runs as expected, summary in $(MODEL_BUILD)/summary.txt"
