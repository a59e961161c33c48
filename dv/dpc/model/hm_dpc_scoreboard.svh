// Cycle scoreboard of hm_dpc_top against the reference model.
class hm_dpc_scoreboard;

  bit              check_apb = 1'b1;
  bit              check_grant = 1'b1;
  bit              check_stretch = 1'b1;
  bit              check_power_pins = 1'b1;
  bit              check_irq = 1'b1;

  int unsigned     print_limit = 12;
  int unsigned     mismatches;
  longint unsigned cycles_checked;
  longint unsigned reads_checked;
  string           first_text;
  int unsigned     field_count[string];
  string           field_first[string];

  function new();
    mismatches = 0;
    cycles_checked = 0;
    reads_checked = 0;
    first_text = "";
  endfunction

  function void note(longint unsigned cycle, string field, longint expected, longint seen);
    string text;
    text = $sformatf("cycle %0d %s: expected 0x%0h, seen 0x%0h", cycle, field, expected, seen);
    if (mismatches == 0) first_text = text;
    if (!field_count.exists(field)) begin
      field_count[field] = 0;
      field_first[field] = text;
    end
    field_count[field]++;
    mismatches++;
    if (mismatches <= print_limit) $display("[%0t] MISMATCH %s", $realtime, text);
  endfunction

  function void compare(longint unsigned cycle, hm_dpc_in_t in, hm_dpc_out_t expected,
                        hm_dpc_out_t seen, bit irq_known);
    cycles_checked++;
    if (check_apb) begin
      if (expected.pready != seen.pready) note(cycle, "pready", expected.pready, seen.pready);
      if (expected.pslverr != seen.pslverr) note(cycle, "pslverr", expected.pslverr, seen.pslverr);
      if ((expected.prdata & expected.prdata_mask) != (seen.prdata & expected.prdata_mask))
        note(cycle, $sformatf("prdata 0x%03h", in.paddr), expected.prdata & expected.prdata_mask,
             seen.prdata & expected.prdata_mask);
      if (in.psel && in.penable && !in.pwrite && expected.pready) reads_checked++;
    end
    if (check_grant && expected.grant != seen.grant) note(cycle, "grant", expected.grant, seen.grant);
    if (check_stretch && expected.clk_stretch != seen.clk_stretch)
      note(cycle, "clk_stretch", expected.clk_stretch, seen.clk_stretch);
    if (check_power_pins && expected.power_pins_known) begin
      if (expected.tgt_valid != seen.tgt_valid) note(cycle, "tgt_valid", expected.tgt_valid, seen.tgt_valid);
      if (expected.tgt_valid && {expected.tgt_code, expected.tgt_slew} != {seen.tgt_code, seen.tgt_slew})
        note(cycle, "tgt code.slew", {expected.tgt_code, expected.tgt_slew}, {seen.tgt_code, seen.tgt_slew});
      if (expected.ratio_valid != seen.ratio_valid)
        note(cycle, "ratio_valid", expected.ratio_valid, seen.ratio_valid);
      if (expected.ratio != seen.ratio) note(cycle, "ratio", expected.ratio, seen.ratio);
    end
    if (check_irq && irq_known && expected.irq != seen.irq) note(cycle, "irq", expected.irq, seen.irq);
  endfunction

  function void summary(string name);
    if (mismatches == 0) begin
      $display("scoreboard %s: %0d cycles and %0d reads, no mismatch", name, cycles_checked,
               reads_checked);
      return;
    end
    $display("scoreboard %s: %0d mismatches in %0d cycles, first at %s", name, mismatches,
             cycles_checked, first_text);
    foreach (field_count[field])
      $display("scoreboard %s: %0d on %s, first at %s", name, field_count[field], field,
               field_first[field]);
  endfunction

endclass
