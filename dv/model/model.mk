# ============================================================================
# model.mk
# Murphi ordering models, run with rumur
# ============================================================================

MODEL_DIR     := dv/model
MODEL_BUILD   := build/model
MODEL_RUMUR   ?= rumur
MODEL_CC      ?= cc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# ---- Configurations ---------------------------------------------------------
# Each configuration is a model file with some constants overridden. The copy
# in the build folder is what rumur compiles.

MODEL_RUNS := msg_port msg_slot msg_rmw pipe

MODEL_SRC_msg_port := stk_order_msg.m
MODEL_SET_msg_port := PARTIAL_WRITES=0 SCRUBS=0 FAULTS=0

MODEL_SRC_msg_slot := stk_order_msg.m
MODEL_SET_msg_slot := $(MODEL_SET_msg_port) SLOTS=1 MAX_BURST=1

# One port with one tracker each way, so a single ID is enough
MODEL_SRC_msg_rmw  := stk_order_msg.m
MODEL_SET_msg_rmw  := PORTS=1 IDS=1 READ_TRACKERS=1 SLOTS=1 MAX_BURST=1 READ_LINES=1

MODEL_SRC_pipe     := stk_order_pipe.m
MODEL_SET_pipe     :=

# Variants that must fail, with the error each must report
MODEL_VARIANTS := msg_v1 msg_v2 msg_v3 msg_v4 msg_v5 pipe_v1 pipe_v2 pipe_v3 pipe_v4 pipe_v5

MODEL_SRC_msg_v1  := stk_order_msg.m
MODEL_SET_msg_v1  := $(MODEL_SET_msg_slot) VARIANT=1
MODEL_ERR_msg_v1  := pending work can progress
MODEL_SRC_msg_v2  := stk_order_msg.m
MODEL_SET_msg_v2  := $(MODEL_SET_msg_rmw) VARIANT=2
MODEL_ERR_msg_v2  := exclusive ownership
MODEL_SRC_msg_v3  := stk_order_msg.m
MODEL_SET_msg_v3  := $(MODEL_SET_msg_rmw) VARIANT=3
MODEL_ERR_msg_v3  := merged line poison differs
MODEL_SRC_msg_v4  := stk_order_msg.m
MODEL_SET_msg_v4  := $(MODEL_SET_msg_port) VARIANT=4
MODEL_ERR_msg_v4  := read older than a write acknowledged
MODEL_SRC_msg_v5  := stk_order_msg.m
MODEL_SET_msg_v5  := $(MODEL_SET_msg_rmw) VARIANT=5
MODEL_ERR_msg_v5  := exclusive ownership
MODEL_SRC_pipe_v1 := stk_order_pipe.m
MODEL_SET_pipe_v1 := VARIANT=1
MODEL_ERR_pipe_v1 := dependencies name older live entries
MODEL_SRC_pipe_v2 := stk_order_pipe.m
MODEL_SET_pipe_v2 := VARIANT=2
MODEL_ERR_pipe_v2 := row-hit bits match the bank
MODEL_SRC_pipe_v3 := stk_order_pipe.m
MODEL_SET_pipe_v3 := VARIANT=3
MODEL_ERR_pipe_v3 := column command to a row that is not open
MODEL_SRC_pipe_v4 := stk_order_pipe.m
MODEL_SET_pipe_v4 := VARIANT=4
MODEL_ERR_pipe_v4 := to an open bank
MODEL_SRC_pipe_v5 := stk_order_pipe.m
MODEL_SET_pipe_v5 := VARIANT=5
MODEL_ERR_pipe_v5 := deadlock

# ---- Build ------------------------------------------------------------------

# sed script that rewrites "  NAME : value;" for every NAME=value pair
model_sed = $(foreach s,$(1),-e 's/^\(  $(word 1,$(subst =, ,$(s)))  *: \)[0-9]*;/\1$(word 2,$(subst =, ,$(s)));/')

$(MODEL_BUILD)/%.m: $(MODEL_DIR)/stk_order_msg.m $(MODEL_DIR)/stk_order_pipe.m $(MODEL_DIR)/model.mk
	@mkdir -p $(MODEL_BUILD)
	sed -e '' $(call model_sed,$(MODEL_SET_$*)) $(MODEL_DIR)/$(MODEL_SRC_$*) > $@
	@for s in $(MODEL_SET_$*); do \
	  grep -q "^  $${s%%=*}  *: $${s#*=};" $@ || { echo "FAIL: $* could not set $$s"; exit 1; }; \
	done

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.m
	$(MODEL_RUMUR) --threads $(MODEL_THREADS) $(if $(findstring msg,$*),--deadlock-detection stuck) \
	  --output $(MODEL_BUILD)/$*.c $<
	$(MODEL_CC) -O2 -mcx16 -o $@ $(MODEL_BUILD)/$*.c -lpthread

# ---- Runs -------------------------------------------------------------------

.PHONY: model model-variants
.SECONDARY: $(addprefix $(MODEL_BUILD)/,$(addsuffix .m,$(MODEL_RUNS) $(MODEL_VARIANTS)))

model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .bin,$(MODEL_RUNS)))
	@fail=0; \
	for m in $(MODEL_RUNS); do \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$m.bin > $(MODEL_BUILD)/$$m.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  states=$$(grep -E '^[[:space:]]*[0-9]+ states, ' $(MODEL_BUILD)/$$m.log | sed 's/^[[:space:]]*//'); \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $(MODEL_BUILD)/$$m.log; then \
	    echo "PASS: $$m  $$states  wall $${secs}s"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "FAIL: $$m  timed out after $(MODEL_TIMEOUT)s"; fail=1; \
	  else \
	    echo "FAIL: $$m  rc=$$rc  $$states  (see $(MODEL_BUILD)/$$m.log)"; \
	    grep -A2 'error trace for' $(MODEL_BUILD)/$$m.log | tail -1; fail=1; \
	  fi; \
	done; \
	exit $$fail

# Every variant must be caught, with its own error
model-variants: $(addprefix $(MODEL_BUILD)/,$(addsuffix .bin,$(MODEL_VARIANTS)))
	@fail=0; \
	$(foreach v,$(MODEL_VARIANTS), \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(v).bin > $(MODEL_BUILD)/$(v).log 2>&1; rc=$$?; \
	  if [ $$rc -eq 124 ]; then echo "FAIL: $(v) timed out"; fail=1; \
	  elif grep -A2 'error trace for' $(MODEL_BUILD)/$(v).log | grep -q '$(MODEL_ERR_$(v))'; then \
	    echo "PASS: $(v) caught: $(MODEL_ERR_$(v))"; \
	  else echo "FAIL: $(v) not caught as '$(MODEL_ERR_$(v))'"; fail=1; fi;) \
	exit $$fail
