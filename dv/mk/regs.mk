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

$(eval $(call vtest,top_regs,tb_top_regs,dv/tb/top/tb_top_regs.f,--timescale 1ns/1ps,))
build-top_regs: $(BUILD)/top_regs/regs.txt

$(eval $(call vtest,top_gates,tb_top_gates,dv/tb/top/tb_top_gates.f,--timescale 1ns/1ps,+codes=$(REGS_CODES)))

$(eval $(call vtest,top_loader,tb_top_loader,dv/tb/top/tb_top_loader.f,--timescale 1ns/1ps,+codes=$(REGS_CODES)))
