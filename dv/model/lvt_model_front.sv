class lvt_model_front;

  int unsigned spc;
  int unsigned num_channels;
  bit last_filtered[MaxChannels];  // f[-1] is 0 after reset

  function new(lvt_build_t build);
    spc = build.spc;
    num_channels = build.num_channels;
  endfunction

  // GLITCH FILTER
  // Filters word W with the raw samples of W+1 as look-ahead. The result of
  // every channel is written to filtered[ch][pos], and previous[ch] returns
  // the filtered level of the sample just before the word.
  function void filter(input lvt_word_t word, input lvt_word_t next_word, input lvt_model_cfg cfg,
                       output lvt_word_t filtered, output bit previous[MaxChannels]);
    bit raw[2*MaxSpc];
    bit level;
    bit steady;
    int length;

    filtered = '0;
    for (int ch = 0; ch < MaxChannels; ch++) begin
      previous[ch] = last_filtered[ch];
      if (ch >= num_channels) continue;

      length = cfg.glitch[ch];
      if (length <= 1) begin
        for (int n = 0; n < spc; n++) filtered[ch][n] = word[ch][n];
        last_filtered[ch] = word[ch][spc-1];
        continue;
      end

      for (int k = 0; k < spc; k++) begin
        raw[k] = word[ch][k];
        raw[spc+k] = next_word[ch][k];
      end

      level = last_filtered[ch];
      for (int n = 0; n < spc; n++) begin
        steady = 1;
        for (int k = 1; k < length; k++) begin
          if (raw[n+k] != raw[n]) steady = 0;
        end
        if (steady) level = raw[n];
        filtered[ch][n] = level;
      end
      last_filtered[ch] = level;
    end
  endfunction

endclass
