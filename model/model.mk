# =============================================================================
# model.mk : Murphi model checks of the link and transaction layers
# =============================================================================

MODEL_BUILD := $(BUILD)/model
MODELS      := replay init tl
MODEL_LIMIT := 300
RUMUR_FLAGS := --deadlock-detection stuck --pack-state off

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# One target per model. The verifier exits nonzero on an error, and the run is
# killed and failed past MODEL_LIMIT seconds.
define MODEL_RULE
model-$(1): model/$(1).m
	@mkdir -p $(MODEL_BUILD)
	rumur $(RUMUR_FLAGS) --output $(MODEL_BUILD)/$(1).c model/$(1).m
	cc -O2 -mcx16 -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	@start=$$$$(date +%s); \
	timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; \
	status=$$$$?; \
	elapsed=$$$$(( $$$$(date +%s) - start )); \
	states=$$$$(grep -E '^[[:space:]]*[0-9]+ states,' $(MODEL_BUILD)/$(1).log | tr -s '[:space:]' ' '); \
	if [ $$$$status -eq 124 ]; then \
	  echo "FAIL model-$(1): longer than $(MODEL_LIMIT) s"; exit 1; \
	elif [ $$$$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$(1).log; then \
	  echo "FAIL model-$(1): see $(MODEL_BUILD)/$(1).log"; exit 1; \
	else \
	  echo "PASS model-$(1):$$$$states wall $$$${elapsed} s"; \
	fi
endef

$(foreach m,$(MODELS),$(eval $(call MODEL_RULE,$(m))))
