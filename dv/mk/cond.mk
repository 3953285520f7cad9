# Conditioning: lint only until the read front end runs at the top level
UNIT_LINT += mk_cond:rtl/cond/mk_cond.f
