# Timing recovery: acquisition sweep, RTL tests, lint and the elastic buffer proof

ITR_F := rtl/itr/mk_itr.f
ITR_TB_F := dv/tb/itr/mk_itr_tb.f
ITR_GEN := dv/gen/channel.py

UNIT_LINT += mk_itr:$(ITR_F)
FORMAL += dv/formal/elastic.sby

# Regenerate the interpolator tables
.PHONY: itr-coef
itr-coef:
	$(PYTHON) rtl/itr/mk_itr_coef.py

# Double-precision acquisition sweep judged per gate, and the interpolator-fed variant
.PHONY: itr-acq-model itr-acq-review
itr-acq-model: $(BUILD)/model/bin/itr_acq
	$(BUILD)/model/bin/itr_acq

itr-acq-review: $(BUILD)/model/bin/itr_acq
	$(BUILD)/model/bin/itr_acq --est interp --report-only

# Frequency re-estimate gains on the tuning seeds, each band against itself without it
ITR_REEST_JOBS ?= 3
ITR_REEST_PAIRS := 0:0 $(foreach k,17 18 19 20 21,$(foreach m,0 1 2 3,$(k):$(m)))

.PHONY: itr-acq-reest-search
itr-acq-reest-search: $(BUILD)/model/bin/itr_acq
	@mkdir -p $(BUILD)/itr_reest
	@rm -f $(BUILD)/itr_reest/*.log $(BUILD)/itr_reest/commands.txt
	@for band in low high; do for pair in $(ITR_REEST_PAIRS); do \
	  set -- $$(echo $$pair | tr ':' ' '); \
	  echo "$(BUILD)/model/bin/itr_acq --seed-base 70000 --gates 96 --only $$band --reest $$band $$1 $$2 \
	    --report-only > $(BUILD)/itr_reest/$${band}_$$1_$$2.log" >> $(BUILD)/itr_reest/commands.txt; \
	done; done
	@echo "itr-acq-reest-search: $$(wc -l < $(BUILD)/itr_reest/commands.txt) runs of the tuning seeds"
	@xargs -P $(ITR_REEST_JOBS) -I {} sh -c '{} || exit 255' < $(BUILD)/itr_reest/commands.txt
	@for band in low high; do for pair in $(ITR_REEST_PAIRS); do \
	  set -- $$(echo $$pair | tr ':' ' '); log=$(BUILD)/itr_reest/$${band}_$$1_$$2.log; \
	  worst=$$(sed -n 's/.*worst gate rms \([0-9.]*\)%.*/\1/p' $$log); \
	  pooled=$$(sed -n 's/.*pooled rms of every gate \([0-9.]*\)%.*/\1/p' $$log); \
	  test -n "$$worst" -a -n "$$pooled" || { echo "itr-acq-reest-search: FAIL no result in $$log"; exit 1; }; \
	  echo "itr-acq-reest-search: band $$band KR $$1 KR_FRAC $$2 worst $$worst% pooled $$pooled%"; \
	done; done

# Acquisition cases: name, ratio, offset, first bit centre, pattern phase, seed
ITR_ACQ_CASES := \
	r102p:1.02:0.003:0.0625:0:11 r102n:1.02:-0.003:0.1875:1:12 \
	r120p:1.20:0.003:0.3125:2:13 r120n:1.20:-0.003:0.4375:3:14 \
	r150p:1.50:0.003:0.5625:0:15 r150n:1.50:-0.003:0.6875:1:16 \
	r180p:1.80:0.003:0.8125:2:17 r180n:1.80:-0.003:0.9375:3:18 \
	r210p:2.10:0.003:0.2500:0:19 r210n:2.10:-0.003:0.7500:1:20 \
	r240p:2.40:0.003:0.1250:2:21 r240n:2.40:-0.003:0.6250:3:22

# Recommended gains by ratio, as the zone field table gives them
ITR_GAINS = $$(awk -v r=$(1) 'BEGIN { \
  if (r < 1.35) print "--kp 12 --kp-frac 1 --ki 21 --ki-frac 3 --acq-gains 12 3 19 3 16"; \
  else print "--kp 12 --kp-frac 2 --ki 20 --ki-frac 2 --acq-gains 11 2 19 3 32" }')

$(BUILD)/itr_acq/cases.list: $(ITR_GEN)
	@mkdir -p $(dir $@)
	@rm -f $@
	@for c in $(ITR_ACQ_CASES); do \
	  set -- $$(echo $$c | tr ':' ' '); \
	  $(PYTHON) $(ITR_GEN) --ratio $$2 --offset $$3 --phase $$4 --pattern $$5 --seed $$6 \
	    $(call ITR_GAINS,$$2) --bits 1200 --out $(BUILD)/itr_acq/$$1 || exit 1; \
	  echo $$1 >> $@; \
	done

# Whole sector at ratio 1.02 with +0.3%, elastic buffer nearly full throughout
$(BUILD)/itr_sector/sector.samples: $(ITR_GEN)
	@mkdir -p $(dir $@)
	$(PYTHON) $(ITR_GEN) --ratio 1.02 --offset 0.003 --phase 0.3 --pattern 2 --seed 31 \
	  --recommended-gains --bits 39100 --out $(BUILD)/itr_sector/sector

$(eval $(call vtest,itr_acq,mk_itr_tb,$(ITR_TB_F),,+list=cases.list +abort=150))
build-itr_acq: $(BUILD)/itr_acq/cases.list

$(eval $(call vtest,itr_sector,mk_itr_tb,$(ITR_TB_F),,+case=sector))
build-itr_sector: $(BUILD)/itr_sector/sector.samples

# Gate 6 of 2.4 with +0.3% of the RTL sweep without erasure flags, the one gate of that sweep over
# 4%, where the fit's frequency error and the loop's wander add up
$(BUILD)/itr_acq_tail/cases.list: $(ITR_GEN)
	@mkdir -p $(dir $@)
	$(PYTHON) $(ITR_GEN) --ratio 2.40 --offset 0.003 --phase 0.203125 --pattern 2 --seed 440006 \
	  $(call ITR_GAINS,2.40) --bits 1200 --out $(BUILD)/itr_acq_tail/r240p_g6 > /dev/null
	@echo r240p_g6 > $@

$(eval $(call vtest,itr_acq_tail,mk_itr_tb,$(ITR_TB_F),,+list=cases.list +clean))
build-itr_acq_tail: $(BUILD)/itr_acq_tail/cases.list
KNOWN_FAIL += itr_acq_tail

# Gates whose first 32 samples are saturated and erased, so the fit must leave out the first windows
ITR_HEAD_CASES := \
	r102h:1.02:-0.003:0.30:2:61 r150h:1.50:0.003:0.50:1:62 r240h:2.40:0.003:0.70:3:63

$(BUILD)/itr_erase_head/cases.list: $(ITR_GEN)
	@mkdir -p $(dir $@)
	@rm -f $@
	@for c in $(ITR_HEAD_CASES); do \
	  set -- $$(echo $$c | tr ':' ' '); \
	  $(PYTHON) $(ITR_GEN) --ratio $$2 --offset $$3 --phase $$4 --pattern $$5 --seed $$6 \
	    $(call ITR_GAINS,$$2) --bits 1200 --out $(BUILD)/itr_erase_head/$$1 || exit 1; \
	  echo $$1 >> $@; \
	done

$(eval $(call vtest,itr_erase_head,mk_itr_tb,$(ITR_TB_F),,+list=cases.list +erase_head=32))
build-itr_erase_head: $(BUILD)/itr_erase_head/cases.list

# Two readers: the committed case on reader 0 alone, then gates that use both readers with the
# gains one step lower, as the zone field table recommends
ITR_TDMR_CASE := $(CURDIR)/dv/tests/cases/channel/r240n_tdmr_seed_kestrel
ITR_TDMR_CASES := \
	b102p:1.02:0.003:0.15:1:71:-1.25 b150n:1.50:-0.003:0.55:2:72:1.5 \
	b240p:2.40:0.003:0.85:3:73:2.75
ITR_TDMR_GAINS = $$(awk -v r=$(1) 'BEGIN { \
  if (r < 1.35) print "--kp 13 --kp-frac 1 --ki 22 --ki-frac 3 --acq-gains 13 3 20 3 16"; \
  else print "--kp 13 --kp-frac 2 --ki 21 --ki-frac 2 --acq-gains 12 2 20 3 32" }')

$(BUILD)/itr_tdmr/cases.list: $(ITR_GEN) $(ITR_TDMR_CASE).samples
	@mkdir -p $(dir $@)
	@echo "$(ITR_TDMR_CASE)" > $@
	@for c in $(ITR_TDMR_CASES); do \
	  set -- $$(echo $$c | tr ':' ' '); \
	  $(PYTHON) $(ITR_GEN) --ratio $$2 --offset $$3 --phase $$4 --pattern $$5 --seed $$6 \
	    --readers 2 --reader-delay $$7 --both-readers $(call ITR_TDMR_GAINS,$$2) --bits 1200 \
	    --out $(BUILD)/itr_tdmr/$$1 > /dev/null || exit 1; \
	  echo $$1 >> $@; \
	done

$(eval $(call vtest,itr_tdmr,mk_itr_tb,$(ITR_TB_F),-GREADERS=2,+list=cases.list))
build-itr_tdmr: $(BUILD)/itr_tdmr/cases.list

# Back-to-back gates with a zone switch from ratio 1.5 to 1.02
$(BUILD)/itr_b2b/b2b.samples: $(ITR_GEN)
	@mkdir -p $(dir $@)
	$(PYTHON) $(ITR_GEN) --ratio 1.5 --offset 0.003 --phase 0.4 --pattern 0 --seed 41 \
	  --next-ratio 1.02 --next-offset 0.003 --next-phase 0.8 --next-pattern 2 --gap 1 \
	  --recommended-gains --bits 1200 --out $(BUILD)/itr_b2b/b2b

$(eval $(call vtest,itr_b2b,mk_itr_tb,$(ITR_TB_F),,+case=b2b))
build-itr_b2b: $(BUILD)/itr_b2b/b2b.samples

# RTL acquisition sweep, 32 gates per point at every ratio and both offsets, each gate judged
# on its own rms (outside CI, about 15 minutes on one core)
ITR_RTL_RATIOS := 1.02 1.20 1.35 1.50 1.80 2.10 2.40
ITR_RTL_OFFSETS := 0.003 -0.003
ITR_RTL_GATES := 32
ITR_RTL_SEED_BASE := 200000

# ITR_RTL_FLAGS=+clean keeps the testbench's erasure flags clear, a separate labelled figure
ITR_RTL_FLAGS :=
ITR_RTL_LOG = sim$(subst +,_,$(ITR_RTL_FLAGS)).log

.PHONY: itr-acq-rtl
itr-acq-rtl: build-itr_acq
	@mkdir -p $(BUILD)/itr_acq_rtl
	@rm -f $(BUILD)/itr_acq_rtl/cases.list
	@echo "itr-acq-rtl: generating $(ITR_RTL_GATES) gates per point"
	@for r in $(ITR_RTL_RATIOS); do o_index=0; for o in $(ITR_RTL_OFFSETS); do \
	  s=0; while [ $$s -lt $(ITR_RTL_GATES) ]; do \
	    name=r$${r}_o$${o}_g$$s; \
	    phase=$$(awk -v s=$$s -v n=$(ITR_RTL_GATES) 'BEGIN { printf "%.6f", (s + 0.5) / n }'); \
	    seed=$$(awk -v b=$(ITR_RTL_SEED_BASE) -v r=$$r -v o=$$o_index -v s=$$s \
	      'BEGIN { printf "%d", b + 1000 * int(100 * r + 0.5) + 100 * o + s }'); \
	    $(PYTHON) $(ITR_GEN) --ratio $$r --offset $$o --phase $$phase --pattern $$((s % 4)) \
	      --seed $$seed $(call ITR_GAINS,$$r) --bits 1200 --out $(BUILD)/itr_acq_rtl/$$name > /dev/null || exit 1; \
	    echo "$$name r$${r}_o$${o}" >> $(BUILD)/itr_acq_rtl/cases.list; \
	    s=$$((s + 1)); \
	  done; \
	  echo "itr-acq-rtl: ratio $$r offset $$o generated"; \
	  o_index=$$((o_index + 1)); \
	done; done
	@echo "itr-acq-rtl: running $$(wc -l < $(BUILD)/itr_acq_rtl/cases.list) gates, log in $(BUILD)/itr_acq_rtl/$(ITR_RTL_LOG)"
	@cd $(BUILD)/itr_acq_rtl && $(abspath $(BUILD))/vbuild/$(VKEY_itr_acq)/sim +list=cases.list +points $(ITR_RTL_FLAGS) > $(ITR_RTL_LOG) 2>&1; \
	  status=$$?; grep -E "point|FAIL|PASS|Fatal" $(ITR_RTL_LOG); exit $$status

# Tracking path alone against a model of the loop, with random window counts
$(eval $(call vtest,itr_track,mk_itr_track_tb,dv/tb/itr/mk_itr_track_tb.f,,))
