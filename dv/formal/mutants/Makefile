# Equivalence proofs of surviving mutants, and the controls that must fail

ROOT  := $(abspath ../../..)
WORK  := $(ROOT)/build/formal/mutants
PROVE := python3 prove.py --work $(WORK)

PROVED   := M026 M028 M034 M040 M050 M065 M066 M070 M087 M088 M113 M125
CONTROLS := M032 M037 M009 M003 M027 M004 M112 M122

.PHONY: all proofs controls $(PROVED) $(addsuffix _control,$(CONTROLS)) clean

all: proofs controls

proofs: $(PROVED)

$(PROVED):
	@$(PROVE) $@

# A fault in the same module, a proved row with every payload compared, a
# paired row with the copies started apart, and the maintenance engine's row
# with its commands queued past the register block. M004 is a waived reset
# fault of the tag pipeline, seen at the outputs in the first cycle, run with
# the settled miter of M065 and M066. M112 is a killed fault of the retry
# queue, paired with the bind way masked, and M113 fails with that output
# compared in every cycle. M122 is a killed fault of the wait queue, paired
# with the held way masked, and M125 fails with the copies started apart.
controls: $(addsuffix _control,$(CONTROLS))
	@$(PROVE) $(firstword $(PROVED)) --unmasked --expect FAIL
	@$(PROVE) M040 --unmasked --expect FAIL
	@$(PROVE) M050 --unmasked --expect FAIL
	@$(PROVE) M087 --unmasked --expect FAIL
	@$(PROVE) M088 --unmasked --expect FAIL
	@$(PROVE) M070 --unmasked --expect FAIL
	@$(PROVE) M113 --every-output --expect FAIL
	@$(PROVE) M125 --unmasked --expect FAIL

$(addsuffix _control,$(CONTROLS)):
	@$(PROVE) $(@:_control=) --expect FAIL

clean:
	rm -rf $(WORK)
