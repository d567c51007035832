MODELS := kvr_bus kvr_run kvr_allon
OUT ?= ../build/model
THREADS ?= 2
TIME_LIMIT ?= 300
# Unpacked states and a state set sized up front trade memory for time. The
# run model peaks at about 450 MB.
RUMUR_FLAGS := --deadlock-detection stuck --threads $(THREADS) \
	--pack-state off --set-capacity 536870912
CFLAGS_MODEL := -O2 -mcx16

.PHONY: all tool clean $(MODELS)

all: $(MODELS)

tool:
	@command -v rumur >/dev/null || (apt-get update && apt-get install -y rumur)

# A run passes only on rumur's own verdict. A time-out, a crash or a missing
# verdict fails.
$(MODELS): %: tool
	@mkdir -p $(OUT)
	rumur $(RUMUR_FLAGS) $@.m --output $(OUT)/$@.c
	cc $(CFLAGS_MODEL) -o $(OUT)/$@ $(OUT)/$@.c -lpthread
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $(OUT)/$@ > $(OUT)/$@.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(OUT)/$@.log | tail -n 1); \
	if [ $$rc -eq 124 ]; then echo "$@: cut at $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $(OUT)/$@.log; then \
	  tail -n 60 $(OUT)/$@.log; echo "$@: FAILED (exit $$rc)"; exit 1; fi; \
	echo "$@: no error, $$states states, $$secs s"

clean:
	rm -rf $(OUT)
