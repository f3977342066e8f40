# Murphi models of the playout buffer; each must finish without error within LIMIT seconds

RUMUR ?= rumur
CC ?= cc
LIMIT ?= 300
ifndef BUILD
BUILD := $(shell mktemp -d)
endif

MODELS := pob_msgs pob_msgs_nbf1 pob_pipe

.PHONY: model
model: $(addprefix $(BUILD)/,$(addsuffix .ok,$(MODELS)))

$(BUILD)/pob_msgs_nbf1.m: pob_msgs.m
	sed -e 's/^  NBF    : 2;/  NBF    : 1;/' $< > $@

$(BUILD)/%.m: %.m
	cp $< $@

$(BUILD)/%.ok: $(BUILD)/%.m
	$(RUMUR) $< -o $(BUILD)/$*.c
	$(CC) -O2 -mcx16 -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	timeout $(LIMIT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1; \
	  status=$$?; grep -E "states|error" $(BUILD)/$*.log | tail -2; \
	  test $$status -eq 0 && grep -q "No error found" $(BUILD)/$*.log
	touch $@
