# MURPHI MODELS
# Each model is checked exhaustively. The verifier stops with an error on a
# failed invariant, an error statement or a liveness property that cannot hold.

MODEL_DIR := build/model
MODEL_NAMES := $(basename $(notdir $(wildcard model/*.m)))
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT := 600
MODEL_THREADS := 2

$(MODEL_DIR)/%.c: model/%.m | $(MODEL_DIR)
	rumur --deadlock-detection off --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(MODEL_DIR)/%.log: $(MODEL_DIR)/%
	timeout $(MODEL_TIMEOUT) $(abspath $<) > $@.tmp 2>&1 || { tail -n 40 $@.tmp; exit 1; }
	grep -q "No error found" $@.tmp
	mv $@.tmp $@

$(MODEL_DIR):
	mkdir -p $@

model: $(foreach name,$(MODEL_NAMES),$(MODEL_DIR)/$(name).log)
	@grep -H -E "states, .* rules fired" $^
