  // TESTS FOR COVER POINTS
  class lvt_cover_tests;
    lvt_tests base;
    lvt_env env;
    lvt_build_t build;

    function new(lvt_tests base);
      this.base = base;
      env = base.env;
      build = base.build;
    endfunction

    // EVENT HOLDOFF 2^24, TIME HOLDOFF 2^40-1, QUALIFIER LIMITS
    // Every UART frame matches, so the first one triggers and either holdoff
    // keeps every later frame out. The third configuration adds both
    // qualifiers at the top of their ranges as leaves of the condition, and a
    // timer of SPC samples that restarts state 0 every word.
    task wide_holdoff();
      lvt_config configuration;
      longint unsigned start;
      longint unsigned count;
      longint unsigned rearms;
      int unsigned frames;
      frames = base.plusarg("FRAMES", 40);
      for (int unsigned index = 0; index < 3; index++) begin
        configuration = base.new_config(PROTO_UART, 0);
        base.exact_uart(configuration);
        configuration.finish();
        base.frequent_trigger(configuration, build.spc);
        base.only_trigger(configuration);
        configuration.seq_extras = 1;
        configuration.single_shot = 0;
        for (int unsigned q = 0; q < NumQualifiers; q++) configuration.qual[q] = '0;
        case (index)
          0: begin
            configuration.holdoff_by_events = 1;
            configuration.holdoff_cond = 0;
            configuration.holdoff_events = LimitMax;
          end
          1: begin
            configuration.holdoff_by_events = 0;
            configuration.holdoff_length_lo = 32'hFFFF_FFFF;
            configuration.holdoff_length_hi = 32'hFF;
          end
          default: begin
            configuration.holdoff_by_events = 0;
            configuration.qual[0].kind = QUAL_SETUP_HOLD;
            configuration.qual[0].clock_channel = ChanW'(configuration.slots[0].channel[LineData]);
            configuration.qual[0].data_mask = '0;
            configuration.qual[0].data_mask[configuration.slots[0].channel[LineData]] = 1'b1;
            configuration.qual[0].setup = '1;
            configuration.qual[0].hold = '1;
            configuration.qual[1].kind = QUAL_PULSE;
            configuration.qual[1].pulse_channel = ChanW'(configuration.slots[0].channel[LineData]);
            configuration.qual[1].pulse_mode = PULSE_INSIDE;
            configuration.qual[1].pulse_min = '0;
            configuration.qual[1].pulse_max = '1;
            configuration.cond[0].qual_mask = 2'b11;
            configuration.timer_state[0] = 0;
            configuration.timer_length[0] = build.spc;
            configuration.branch[0][1] = configuration.idle_branch();
            configuration.branch[0][1].enable = 1;
            configuration.branch[0][1].kind = BR_TIMEOUT;
            configuration.branch[0][1].index = 0;
            configuration.branch[0][1].action = ACT_RESTART;
          end
        endcase
        rearms = env.scoreboard.model.rearm_count();
        base.arm_config(configuration);
        env.start_traffic(configuration, frames, 0);
        start = env.scoreboard.predicted;
        env.run_traffic();
        base.predicted_since(start, count);
        $display("configuration %0d: %0d frames, %0d records predicted", index,
                 env.gens.size() > 0 ? env.gens[0].frames_sent : frames, count);
        if (index < 2 && count != 1) begin
          env.error($sformatf("%s holdoff at the top of its range: %0d records predicted, not 1",
                              index == 0 ? "event" : "time", count));
        end
        if (index == 2 && count < 2) env.error("qualifier leaves: fewer than 2 records predicted");
      end
    endtask

    task run(string name, output bit found);
      found = 1;
      case (name)
        "wide_holdoff": wide_holdoff();
        default: found = 0;
      endcase
    endtask
  endclass
