# Protocol models of the interval controller, checked with rumur (make model)
BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
MODELS := ivl_msg ivl_triple ivl_split ivl_cycle

# The message models must never get stuck. The cycle model always has a clock
# step, so it checks progress with a liveness property instead.
DEADLOCK_ivl_msg := stuck
DEADLOCK_ivl_triple := stuck
DEADLOCK_ivl_split := stuck
DEADLOCK_ivl_cycle := off

.PHONY: all clean $(MODELS)

all: $(MODELS)

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	$(RUMUR) --deadlock-detection $(DEADLOCK_$*) --output $@ $<

# The triple model is the message model with TRIPLE set
$(BUILD)/ivl_triple.m: ivl_msg.m
	@mkdir -p $(BUILD)
	sed 's/^  TRIPLE: false;$$/  TRIPLE: true;/' $< > $@
	@grep -q '^  TRIPLE: true;$$' $@ || { echo "ivl_triple: no TRIPLE constant in $<" >&2; exit 1; }

$(BUILD)/ivl_triple.c: $(BUILD)/ivl_triple.m
	$(RUMUR) --deadlock-detection $(DEADLOCK_ivl_triple) --output $@ $<

# The split model is the message model with SPLIT set
$(BUILD)/ivl_split.m: ivl_msg.m
	@mkdir -p $(BUILD)
	sed 's/^  SPLIT: false;$$/  SPLIT: true;/' $< > $@
	@grep -q '^  SPLIT: true;$$' $@ || { echo "ivl_split: no SPLIT constant in $<" >&2; exit 1; }

$(BUILD)/ivl_split.c: $(BUILD)/ivl_split.m
	$(RUMUR) --deadlock-detection $(DEADLOCK_ivl_split) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(MODELS): %: $(BUILD)/%
	timeout 300 $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || { tail -40 $(BUILD)/$@.log; exit 1; }
	@grep -E "No error found|states, " $(BUILD)/$@.log

clean:
	rm -rf $(BUILD)
