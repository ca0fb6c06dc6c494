# Murphi models: message level (nine request families, one line) and the lookup pipeline.

BUILD   ?= ../../build/murphi
MSG     := $(foreach k,0 1 2 3 4 5 6 7 8,mhn_msg_$(k))
MODELS  := $(MSG) mhn_pipe
CFLAGS  := -O2 -mcx16 -pthread

.PHONY: all $(MODELS)

all: $(MODELS)

$(MODELS): %: $(BUILD)/%
	timeout 300 $(BUILD)/$@

$(BUILD)/mhn_msg_%.m: mhn_msg.m
	mkdir -p $(BUILD)
	sed -e 's/^  OPSET: 0;/  OPSET: $*;/' -e 's/^  NA: 2; /  NA: 1; /' $< > $@

$(BUILD)/%.m: %.m
	mkdir -p $(BUILD)
	cp $< $@

$(BUILD)/%: $(BUILD)/%.m
	rumur --deadlock-detection stuck --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c
