TOP_CASES += private-model private-decode crt-classes crt-chosen crt-malformed dh-classes dh-malformed private-retry private-entropy \
             private-aborts private-scan

# DH at classes 5 to 8 runs for minutes, so it stays out of the test list
PRIVATE_LONG := dh-classes-large
PRIVATE_FIGURES := rsa-crt-cycles dh-cycles
FIGURES += $(PRIVATE_FIGURES)

.PHONY: $(addprefix test-top-,$(PRIVATE_LONG)) $(PRIVATE_FIGURES)

$(addprefix test-top-,$(PRIVATE_LONG)): test-top-%: $(TOP_BIN)
	$(TOP_BIN) +test=$* $(TOP_RUNFLAGS)

$(PRIVATE_FIGURES): $(TOP_BIN)
	$(TOP_BIN) +test=$@ $(TOP_RUNFLAGS)
