# Murphi models of the L1/L2 coherence protocol and the L1 control pipe

MODEL_DIR   := model
MODEL_BUILD ?= build/model
MODEL_CC    ?= cc
MODEL_LIMIT ?= 300

RUMUR_FLAGS := --threads 2
MODEL_CFLAGS := -O2 -mcx16

.PHONY: model model-tool

model-tool:
	@command -v rumur >/dev/null || { apt-get update && apt-get install -y rumur; }

# $(call model_run,name,source,sed script): must pass with every cover hit
define model_run
	@mkdir -p $(MODEL_BUILD)
	@sed -e '$(3)' $(2) > $(MODEL_BUILD)/$(1).m
	@rumur $(RUMUR_FLAGS) -o $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	@start=$$(date +%s); \
	timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -E 'states, .* rules fired' $(MODEL_BUILD)/$(1).log | sed 's/^[[:space:]]*/$(1): /'; \
	echo "$(1): $$((end - start)) s wall"; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$(1).log \
	   || grep -q 'not hit' $(MODEL_BUILD)/$(1).log; then \
	  echo "$(1): FAILED, see $(MODEL_BUILD)/$(1).log"; exit 1; fi
endef

# $(call model_fail,name,source,rule,expected message[,sed script]): the rule
# cleared must fail
define model_fail
	@mkdir -p $(MODEL_BUILD)
	@sed -e 's/^\(  $(3):\) *1;/\1 0;/' -e '/^-- COVERAGE/,$$d' -e '$(5)' $(2) > $(MODEL_BUILD)/$(1).m
	@grep -q '^  $(3): 0;' $(MODEL_BUILD)/$(1).m
	@rumur $(RUMUR_FLAGS) -o $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	@timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; \
	if grep -q '$(4)' $(MODEL_BUILD)/$(1).log; then \
	  echo "$(1): $(3) cleared fails as expected ($(4))"; \
	else echo "$(1): $(3) cleared did not fail with '$(4)'"; exit 1; fi
endef

COHERENCE := $(MODEL_DIR)/coherence.m
CTRL_PIPE := $(MODEL_DIR)/ctrl_pipe.m
ONE_WAY   := s/^  WayCount: 2;/  WayCount: 1;/;/^-- TWO-WAY COVERAGE/,/^-- EVICTION COVERAGE/d
TWO_WAY   := /^-- EVICTION COVERAGE/,$$d
THREE_LINES := s/^  LineCount: 2; /  LineCount: 3; /

model: model-tool
	$(call model_run,coherence,$(COHERENCE),)
	$(call model_run,coherence_3,$(COHERENCE),s/^  CacheCount: 2;/  CacheCount: 3;/)
	$(call model_run,ctrl_pipe,$(CTRL_PIPE),$(TWO_WAY))
	$(call model_run,ctrl_pipe_evict,$(CTRL_PIPE),$(ONE_WAY))
	$(call model_fail,coherence_no_gack_rule,$(COHERENCE),PROBE_AFTER_GACK,probe between grant beats)
	$(call model_fail,coherence_no_release_hold,$(COHERENCE),HOLD_PROBE_ON_RELEASE,release from a cache without the line)
	$(call model_fail,coherence_no_release_accept,$(COHERENCE),RELEASE_WHILE_PROBING,deadlock)
	$(call model_fail,coherence_no_grant_hold,$(COHERENCE),HOLD_PROBE_AFTER_GRANT,line lost before the missing op used it)
	$(call model_fail,coherence_no_link_drop,$(COHERENCE),LINK_RESET_DROP,second message of one line on a channel)
	$(call model_fail,ctrl_pipe_no_grant_hold,$(CTRL_PIPE),HOLD_PROBE_AFTER_GRANT,line lost before the missing op used it)
	$(call model_fail,ctrl_pipe_no_pin,$(CTRL_PIPE),PIN_DRAIN,probe takes a pinned line)
	$(call model_fail,ctrl_pipe_no_wake_first,$(CTRL_PIPE),WAKE_FIRST,post-grant hold ended)
	$(call model_fail,ctrl_pipe_no_miss_stall,$(CTRL_PIPE),NO_MISS_UNDER_HOLD,post-grant hold ended,$(THREE_LINES))
