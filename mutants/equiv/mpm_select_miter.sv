// Modulator miter with the mutant in the selector of the second copy.
config mpm_select_miter;
  design mpm_miter;
  instance mpm_miter.gate use hm_mpm;
  instance mpm_miter.gate.u_select use hm_mpm_select_mutant;
endconfig
