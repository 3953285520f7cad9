# Commit: lint only until the read path runs at the top level
UNIT_LINT += mk_commit:rtl/commit/mk_commit.f
