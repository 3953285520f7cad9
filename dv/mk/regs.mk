# Registers, gates, code loader and the top-level register tests

UNIT_LINT += mk_regs:rtl/regs/mk_regs.f
FORMAL += dv/formal/gates.sby

REGS_CC ?= gcc
REGS_CODES := $(CURDIR)/dv/tests/cases/codes

# Header dump that the register map test checks against the RTL
$(BUILD)/top_regs/regs.txt: dv/tb/top/regs_header_dump.c sw/mk_regs.h
	@mkdir -p $(dir $@)
	$(REGS_CC) -O2 -std=c11 -Wall -Wextra -Werror -Isw $< -o $(BUILD)/top_regs/regs_header_dump
	$(BUILD)/top_regs/regs_header_dump > $@

$(eval $(call toptest,top_regs,sr,))
build-top_regs: $(BUILD)/top_regs/regs.txt

$(eval $(call toptest,top_gates,sr,+codes=$(REGS_CODES)))

$(eval $(call toptest,top_loader,sr,+codes=$(REGS_CODES)))
