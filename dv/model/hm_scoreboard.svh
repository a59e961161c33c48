// Cycle scoreboard of hm_top against the reference model.
class hm_scoreboard;

  // Groups of ports that a test compares
  bit              check_apb                                        = 1'b1;
  bit              check_pins                                       = 1'b1;
  bit              check_fine                                       = 1'b1;
  bit              check_irq                                        = 1'b1;
  bit              check_ready                                      = 1'b1;

  int unsigned     print_limit                                      = 12;
  int unsigned     mismatches;
  longint unsigned cycles_checked;
  longint unsigned first_cycle;
  string           first_text;
  int unsigned     field_count[string];  // mismatches per port
  string           field_first[string];  // first mismatch per port

  function new();
    mismatches = 0;
    cycles_checked = 0;
    first_text = "";
  endfunction

  function void note(longint unsigned cycle, string field, longint expected, longint seen);
    string text;
    text = $sformatf("cycle %0d %s: expected 0x%0h, seen 0x%0h", cycle, field, expected, seen);
    if (mismatches == 0) begin
      first_cycle = cycle;
      first_text  = text;
    end
    if (!field_count.exists(field)) begin
      field_count[field] = 0;
      field_first[field] = text;
    end
    field_count[field]++;
    mismatches++;
    if (mismatches <= print_limit) $display("[%0t] MISMATCH %s", $realtime, text);
  endfunction

  function void compare(longint unsigned cycle, hm_out_t expected, hm_out_t seen);
    cycles_checked++;
    if (check_apb) begin
      if (expected.pready != seen.pready) note(cycle, "pready", expected.pready, seen.pready);
      if (expected.prdata != seen.prdata) note(cycle, "prdata", expected.prdata, seen.prdata);
      if (expected.pslverr != seen.pslverr) note(cycle, "pslverr", expected.pslverr, seen.pslverr);
    end
    if (check_ready && expected.tgt_ready != seen.tgt_ready)
      note(cycle, "tgt_ready", expected.tgt_ready, seen.tgt_ready);
    if (check_pins) begin
      if (expected.en != seen.en) note(cycle, "phase_en", expected.en, seen.en);
      if (expected.pwm != seen.pwm) note(cycle, "phase_pwm", expected.pwm, seen.pwm);
    end
    if (check_fine) begin
      if (expected.fine_strobe != seen.fine_strobe)
        note(cycle, "fine_strobe", expected.fine_strobe, seen.fine_strobe);
      else if (expected.fine_strobe &&
               (expected.fine_phase != seen.fine_phase || expected.fine_code != seen.fine_code))
        note(cycle, "fine phase.code", {expected.fine_phase, 3'b0, expected.fine_code}, {
             seen.fine_phase, 3'b0, seen.fine_code});
    end
    if (check_irq && expected.irq != seen.irq) note(cycle, "irq", expected.irq, seen.irq);
  endfunction

  function void summary(string name);
    if (mismatches == 0) begin
      $display("scoreboard %s: %0d cycles, no mismatch", name, cycles_checked);
      return;
    end
    $display("scoreboard %s: %0d mismatches in %0d cycles, first at %s", name, mismatches,
             cycles_checked, first_text);
    foreach (field_count[field])
    $display(
        "scoreboard %s: %0d on %s, first at %s", name, field_count[field], field, field_first[field]
    );
  endfunction

endclass
