# Write path: lint and tests run through mk_channel and the write tests

# Intake alignment and bounds at small sizes
FORMAL += dv/formal/wpath_intake.sby

# Bit-rate accumulator keeps 3 to 8 bits a cycle for every clamped ratio
FORMAL += dv/formal/wpath_rate.sby
