# Framing: lint only until the read front end runs at the top level
UNIT_LINT += mk_frame:rtl/frame/mk_frame.f

# Framing: preamble qualification with break tolerances over directed and random gates
$(eval $(call vtest,frame_qual,mk_frame_qual_tb,dv/tb/frame/mk_frame_qual_tb.f,,))

# Framing: one-beat gates, alone, after a whole sector and a hunting gate, and before a sector
$(eval $(call vtest,frame_short,mk_frame_short_tb,dv/tb/frame/mk_frame_short_tb.f,,))
# Framing: a tentative sync candidate kept or replaced by later matches on consecutive beats
$(eval $(call vtest,frame_replace,mk_frame_replace_tb,dv/tb/frame/mk_frame_replace_tb.f,,))
