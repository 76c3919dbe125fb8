# Murphi models, checked with rumur

BUILD  ?= build
RUMUR  ?= rumur
CC     ?= cc
MODELS := queue_protocol cq_pipeline

.PHONY: all $(MODELS) clean

all: $(MODELS)

# Generate, compile and run one verifier. A failed property or a verifier
# that ends without its clean status fails the target.
$(MODELS): %: $(BUILD)/%
	@echo "model $@: running"
	@$(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || { tail -n 60 $(BUILD)/$@.log; echo "model $@: FAILED"; exit 1; }
	@grep -q "No error found" $(BUILD)/$@.log || { tail -n 20 $(BUILD)/$@.log; echo "model $@: FAILED"; exit 1; }
	@grep "states, " $(BUILD)/$@.log
	@echo "model $@: passed"

$(BUILD)/%.c: %.m
	mkdir -p $(BUILD)
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

clean:
	rm -rf $(BUILD)
