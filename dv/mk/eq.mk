# Equalizer: lint only until the read front end runs at the top level
UNIT_LINT += mk_eq:rtl/eq/mk_eq.f
