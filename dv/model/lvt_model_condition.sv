class lvt_model_condition;

  int unsigned index;
  int unsigned num_slots;
  lvt_model_cfg cfg;

  bit fire;
  int unsigned source;
  int unsigned field;

  function new(int unsigned index, lvt_build_t build);
    this.index = index;
    num_slots  = build.num_slots;
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  // TWO-LEVEL TREE AT ONE POSITION
  function void evaluate(const ref bit fired[MaxSlots][NumComparators],
                         const ref bit level[MaxSlots][NumComparators],
                         const ref bit qual_fired[NumQualifiers]);
    bit term_fire;
    bit term_level;
    bit top_level;
    bit any_child;
    bit found;
    bit [NumComparators-1:0] mask;

    fire   = 0;
    source = 0;
    field  = FIELD_NONE;
    if (!cfg.cond_enable[index]) return;

    any_child = 0;
    found = 0;
    top_level = cfg.cond_top_and[index];
    for (int s = 0; s < num_slots; s++) begin
      mask = cfg.cond_cmp_mask[index][s];
      if (!cfg.cond_slot_mask[index][s] || mask == 0) continue;
      any_child  = 1;

      term_level = cfg.cond_slot_and[index][s];
      term_fire  = 0;
      for (int c = 0; c < NumComparators; c++) begin
        if (!mask[c]) continue;
        if (cfg.cond_slot_and[index][s]) term_level &= level[s][c];
        else term_level |= level[s][c];
        if (fired[s][c]) term_fire = 1;
      end
      term_fire &= term_level;

      if (cfg.cond_top_and[index]) top_level &= term_level;
      else top_level |= term_level;

      if (term_fire && !found) begin
        found  = 1;
        source = s;
        for (int c = NumComparators - 1; c >= 0; c--) begin
          if (mask[c] && fired[s][c]) field = cfg.cmp_field[s][c];
        end
      end
    end

    // a qualifier level is true only at its own event
    for (int q = 0; q < NumQualifiers; q++) begin
      if (!cfg.cond_qual_mask[index][q]) continue;
      any_child = 1;
      if (cfg.cond_top_and[index]) top_level &= qual_fired[q];
      else top_level |= qual_fired[q];
      if (qual_fired[q] && !found) begin
        found  = 1;
        source = SrcQual0 + q;
        field  = QUAL0 + q;
      end
    end

    fire = any_child && found && top_level;
  endfunction

endclass
