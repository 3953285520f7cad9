# Slot store: lint only until the read path runs at the top level
UNIT_LINT += mk_slot_store:rtl/slot/mk_slot_store.f
