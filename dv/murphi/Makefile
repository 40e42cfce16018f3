# Murphi models of the L1 ordering rules; each model also runs once with
# each of its decisions switched off, which must fail
RUMUR ?= rumur
CC ?= cc
BUILD ?= build
CFLAGS := -O2 -mcx16
LDLIBS := -lpthread

.PHONY: all
all: $(BUILD)/l1_order.pass $(BUILD)/l1_pipe.pass

$(BUILD)/%.pass: %.m
	@mkdir -p $(BUILD)
	$(RUMUR) --deadlock-detection=stuck $< --output $(BUILD)/$*.c
	$(CC) $(CFLAGS) -o $(BUILD)/$* $(BUILD)/$*.c $(LDLIBS)
	timeout 300 $(BUILD)/$* > $(BUILD)/$*.log 2>&1
	grep -q "No error found" $(BUILD)/$*.log
	@for switch in $$(sed -n 's/^  \([A-Za-z]*\): true;.*/\1/p' $<); do \
	  sed "s/^  $$switch: true;/  $$switch: false;/" $< > $(BUILD)/$*_no$$switch.m; \
	  $(RUMUR) --deadlock-detection=stuck $(BUILD)/$*_no$$switch.m --output $(BUILD)/$*_no$$switch.c >/dev/null; \
	  $(CC) $(CFLAGS) -o $(BUILD)/$*_no$$switch $(BUILD)/$*_no$$switch.c $(LDLIBS); \
	  if timeout 300 $(BUILD)/$*_no$$switch > $(BUILD)/$*_no$$switch.log 2>&1; then \
	    echo "$* without $$switch: no counterexample"; exit 1; fi; \
	  grep -m1 "failed\|deadlock" $(BUILD)/$*_no$$switch.log | sed "s/^/$* without $$switch: /"; \
	done
	@touch $@
