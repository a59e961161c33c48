// Tests of the power path (energy, averages, limit loops, P-state), added later.
