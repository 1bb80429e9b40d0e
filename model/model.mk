# ============================================================================
# model.mk : Murphi model checks, run outside CI
# ============================================================================

MODELS       := order release mirror
MODEL_BUILD  := $(BUILD)/model

# The release model checks progress with its own invariant, because its
# drained end state repeats and would read as a stuck state
MODEL_FLAGS_order   := --deadlock-detection stuck
MODEL_FLAGS_release := --deadlock-detection off

# The pair model checks progress with its own invariant, because detach and
# the primary stop are enabled in nearly every state and would hide a stuck
# pair. Two threads keep it to a fair share of a shared machine.
MODEL_FLAGS_mirror  := --deadlock-detection off --threads 2

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# A missing rumur fails the target
$(addprefix model-,$(MODELS)): model-%: model/%.m
	@command -v rumur > /dev/null || { echo "rumur is not on PATH (Debian package rumur)"; exit 1; }
	mkdir -p $(MODEL_BUILD)
	rumur $(MODEL_FLAGS_$*) $< -o $(MODEL_BUILD)/$*.c
	cc -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	$(MODEL_BUILD)/$* | tee $(MODEL_BUILD)/$*.log
	grep -q "No error found" $(MODEL_BUILD)/$*.log
