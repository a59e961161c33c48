// Power path of the reference model (energy, averages, limit loops, P-state), added later.
