// Strobe beats of the translator and centroid testbenches

  // Build the tick and progress beats of a strobe, without a cluster. The including testbench
  // declares beat_t with the translator's tick and progress fields, and test_random.
  function automatic beat_t strobe_beat(input logic [AK_CN_W-1:0] crossing, input bit progress);
    beat_t beat;
    beat = '0;
    beat.tick_valid = !progress;
    beat.tick_cn = crossing;
    beat.tick_mask = AK_LINKS'(test_random.next());
    beat.tick_restart = beat.tick_cn[0] ^ beat.tick_mask[0];
    beat.prog_valid = progress;
    beat.prog_cn = crossing - 1'b1;
    return beat;
  endfunction
