# Framing: lint only until the read front end runs at the top level
UNIT_LINT += mk_frame:rtl/frame/mk_frame.f
