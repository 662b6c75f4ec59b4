TOP_CASES += private-model private-decode crt-classes crt-classes-large crt-chosen crt-malformed dh-classes dh-classes-5 \
             dh-malformed private-retry private-pair-cut private-entropy private-aborts private-scan

TOP_CASES += private-entropy-fail crt-target

# every malformed case at class 2 and every chosen message on the short modulus, outside make ci
TOP_CASES += crt-chosen-full crt-malformed-full dh-malformed-full
TOP_LONG  += crt-chosen-full crt-malformed-full dh-malformed-full

# DH at classes 6 to 8 and the random runs take minutes, so they stay out of the test list
PRIVATE_LONG := dh-classes-large
PRIVATE_RANDOM_SEEDS := 1 2 3 4
LONG_TESTS += $(addprefix test-top-,$(PRIVATE_LONG)) $(addprefix test-top-private-random-,$(PRIVATE_RANDOM_SEEDS))
# CRT at classes 7 and 8 and DH at class 5 take minutes too, so they run with the long runs, outside make ci
TOP_LONG += crt-classes-large dh-classes-5
PRIVATE_FIGURES := rsa-crt-cycles dh-cycles
FIGURES += $(PRIVATE_FIGURES)

.PHONY: $(addprefix test-top-,$(PRIVATE_LONG)) $(addprefix test-top-private-random-,$(PRIVATE_RANDOM_SEEDS)) \
        $(PRIVATE_FIGURES)

$(addprefix test-top-,$(PRIVATE_LONG)): test-top-%: $(TOP_BIN)
	$(TOP_BIN) +test=$* $(TOP_RUNFLAGS)

$(addprefix test-top-private-random-,$(PRIVATE_RANDOM_SEEDS)): test-top-private-random-%: $(TOP_BIN)
	$(TOP_BIN) +test=private-random +verilator+rand+reset+2 +verilator+seed+$* +seed=$*

$(PRIVATE_FIGURES): $(TOP_BIN)
	$(TOP_BIN) +test=$@ $(TOP_RUNFLAGS)
