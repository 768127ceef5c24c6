MODEL_DIR := build/model
MODELS := rpf_messages rpf_messages_retry rpf_messages_region rpf_pipeline rpf_arbiter
MODEL_LIMIT := 300
RUMUR_FLAGS := --deadlock-detection stuck

.PHONY: model model-stated

$(MODEL_DIR):
	mkdir -p $@

# RUMUR
$(MODEL_DIR)/rumur.stamp: | $(MODEL_DIR)
	command -v rumur >/dev/null || (apt-get update && apt-get install -y rumur)
	command -v rumur >/dev/null
	touch $@

# Configurations of the messages model, generated from its constants.
$(MODEL_DIR)/rpf_messages_retry.m: dv/model/rpf_messages.m | $(MODEL_DIR)
	sed -e 's/^  ATOMICS: true;/  ATOMICS: false;/' -e 's/^  RETRY: false;/  RETRY: true;/' $< > $@
	! cmp -s $< $@

$(MODEL_DIR)/rpf_messages_region.m: dv/model/rpf_messages.m | $(MODEL_DIR)
	sed -e 's/^  ATOMICS: true;/  ATOMICS: false;/' -e 's/^  SECOND_GRANULE: false;/  SECOND_GRANULE: true;/' $< > $@
	! cmp -s $< $@

$(MODEL_DIR)/%.c: dv/model/%.m $(MODEL_DIR)/rumur.stamp
	rumur $(RUMUR_FLAGS) $< --output $@

$(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m $(MODEL_DIR)/rumur.stamp
	rumur $(RUMUR_FLAGS) $< --output $@

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	cc -O2 -mcx16 -o $@ $< -lpthread

# A run passes only when the verifier reports no error and a finished search.
model: $(addprefix $(MODEL_DIR)/,$(MODELS))
	@set -e; for m in $(MODELS); do \
	  echo "== $$m"; \
	  start=$$(date +%s); \
	  if ! timeout $(MODEL_LIMIT) $(MODEL_DIR)/$$m > $(MODEL_DIR)/$$m.log 2>&1; then \
	    tail -n 40 $(MODEL_DIR)/$$m.log; echo "$$m: failed or over $(MODEL_LIMIT) s"; exit 1; fi; \
	  grep -q "No error found" $(MODEL_DIR)/$$m.log || { echo "$$m: no clean result"; exit 1; }; \
	  grep -h "states, .* rules fired" $(MODEL_DIR)/$$m.log | tail -n 1; \
	  echo "$$m: $$(( $$(date +%s) - start )) s wall"; \
	done

# STATED ARCHITECTURE
# Copies with the model's fixes taken out, as the architecture states them.
# Each must fail with its recorded error. These are deliberate faults.
$(MODEL_DIR)/stated_pipeline.m: dv/model/rpf_pipeline.m | $(MODEL_DIR)
	sed 's/^  WRITE_HISTORY: 2;/  WRITE_HISTORY: 0;/' $< > $@
	! cmp -s $< $@

$(MODEL_DIR)/stated_arbiter.m: dv/model/rpf_arbiter.m | $(MODEL_DIR)
	sed 's/^  ESCALATE: true;/  ESCALATE: false;/' $< > $@
	! cmp -s $< $@

$(MODEL_DIR)/stated_messages.m: dv/model/rpf_messages.m | $(MODEL_DIR)
	sed 's/^  FILL_HOLDS_SNOOP: true;/  FILL_HOLDS_SNOOP: false;/' $< > $@
	! cmp -s $< $@

model-stated: $(MODEL_DIR)/stated_pipeline $(MODEL_DIR)/stated_arbiter $(MODEL_DIR)/stated_messages
	@set -e; \
	check() { timeout $(MODEL_LIMIT) $(MODEL_DIR)/$$1 > $(MODEL_DIR)/$$1.log 2>&1 || true; \
	  grep -q "$$2" $(MODEL_DIR)/$$1.log || { echo "$$1: expected error not found"; exit 1; }; \
	  echo "$$1: fails as expected ($$2)"; }; \
	check stated_pipeline "P3 sees a stale directory row"; \
	check stated_arbiter "no operation waits past the bound"; \
	check stated_messages 'invariant "inclusion" failed'
