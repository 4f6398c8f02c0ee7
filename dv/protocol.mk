# =============================================================================
# protocol.mk : Murphi models of the control link and image pipeline
# =============================================================================

PROTOCOL_DIR    := dv/protocol
PROTOCOL_BUILD  := $(BUILD)/protocol
PROTOCOL_MODELS := link image itm_link

RUMUR           ?= rumur
RUMUR_FLAGS     := --threads 2
PROTOCOL_CFLAGS := -O2 -mcx16
PROTOCOL_LIMIT  := 300

.PHONY: model $(addprefix model-,$(PROTOCOL_MODELS))
model: $(addprefix model-,$(PROTOCOL_MODELS))

# -----------------------------------------------------------------------------
# generate, compile and check one model
# -----------------------------------------------------------------------------

# A model fails on a non-zero exit, a time-out or a summary without
# "No error found", so a crash or a cut-short run never passes.
$(addprefix model-,$(PROTOCOL_MODELS)): model-%: $(PROTOCOL_DIR)/%.m
	mkdir -p $(PROTOCOL_BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $(PROTOCOL_BUILD)/$*.c $<
	$(CC) $(PROTOCOL_CFLAGS) -o $(PROTOCOL_BUILD)/$* $(PROTOCOL_BUILD)/$*.c -lpthread
	timeout $(PROTOCOL_LIMIT) $(PROTOCOL_BUILD)/$* > $(PROTOCOL_BUILD)/$*.log 2>&1 || \
	  { tail -n 40 $(PROTOCOL_BUILD)/$*.log; echo "model $*: error found, crash or time-out"; exit 1; }
	grep -q "No error found" $(PROTOCOL_BUILD)/$*.log || \
	  { tail -n 40 $(PROTOCOL_BUILD)/$*.log; echo "model $*: no clean summary"; exit 1; }
	@grep -E "states, .* rules fired" $(PROTOCOL_BUILD)/$*.log | sed 's/^[[:space:]]*/model $*: /'
