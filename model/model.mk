# ============================================================================
# model.mk : Murphi model checks, run outside CI
# ============================================================================

MODELS       := order release
MODEL_BUILD  := $(BUILD)/model

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# Every model runs with stuck-state deadlock detection; a missing rumur fails
$(addprefix model-,$(MODELS)): model-%: model/%.m
	@command -v rumur > /dev/null || { echo "rumur is not on PATH (Debian package rumur)"; exit 1; }
	mkdir -p $(MODEL_BUILD)
	rumur --deadlock-detection stuck $< -o $(MODEL_BUILD)/$*.c
	cc -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	$(MODEL_BUILD)/$* | tee $(MODEL_BUILD)/$*.log
	grep -q "No error found" $(MODEL_BUILD)/$*.log
