# protocol models, run outside CI: make -C dv/model (or make model at the top)
BUILD ?= ../../build/model
MODELS := rfdr_log rfdr_commit

all: $(addprefix $(BUILD)/,$(addsuffix .ok,$(MODELS)))

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	rumur --deadlock-detection stuck --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

$(BUILD)/%.ok: $(BUILD)/%.bin
	timeout 300 $< > $(BUILD)/$*.log 2>&1; rc=$$?; tail -4 $(BUILD)/$*.log; \
	  grep -q "No error found" $(BUILD)/$*.log && [ $$rc -eq 0 ] && touch $@

clean:
	rm -rf $(BUILD)

.PHONY: all clean
