// ECC cases of the top-level testbench

  int     ecc_fd = 0;
  longint ecc_cycles = 0;
  int     ecc_start = 20;

  function automatic bit ecc_case(string name);
    return name == "top_scrub" || name == "top_upsets_free" || name == "top_scrub_drop";
  endfunction

  function automatic void ecc_note(string text);
    if (ecc_fd != 0) $fwrite(ecc_fd, "%s\n", text);
  endfunction

  // Pop every entry of the error log into the notes
  task automatic ecc_drain_log();
    logic [31:0] first, detail;
    for (int entry = 0; entry < 64; entry++) begin
      read_register(AK_REG_ERRLOG0, first);
      if (!first[31]) break;
      read_register(AK_REG_ERRLOG1, detail);
      ecc_note($sformatf("E %0d %0d %0d %0d %0d", now(), first[30:26], first[25:21], first[11:0], detail[15:0]));
    end
  endtask

  task automatic ecc_note_register(string name, logic [15:0] address);
    logic [31:0] value;
    read_register(address, value);
    ecc_note($sformatf("V %s %0d", name, value));
  endtask

  task automatic ecc_note_counters(string tag);
    logic [31:0] value;
    ecc_note_register({tag, "_corrected"}, AK_REG_ECC_CORRECTED);
    ecc_note_register({tag, "_uncorrectable"}, AK_REG_ECC_UNCORRECTABLE);
    read_register(AK_REG_ERRLOG_STATUS, value);
    ecc_note($sformatf("V %s_lost %0d", tag, value[31:16]));
  endtask

  // Page at a position of a free list in the order the sweep builds it, as {bank, index}
  function automatic int ecc_list_page(int list, int position);
    return ((list + position % 4) % 4) * 1024 + 4 * (position / 4) + list;
  endfunction

  task automatic ecc_setup();
    ecc_fd = $fopen({folder, "/ecc.log"}, "w");
    if (ecc_fd == 0) fail($sformatf("cannot write %s/ecc.log", folder));
    trig_links(4, 0.5625);
    timing.accept_per_million = 0;
    check_args = "";
    case (test)
      "top_scrub": begin
        ecc_start = 20;
        ecc_cycles = 70000;
      end
      "top_upsets_free": begin
        ecc_start = 40;
        ecc_cycles = (latency + 40) * period;
        check_args = "--free-lists";
      end
      "top_scrub_drop": begin
        target_load(1.0);
        timing.accept_per_million = 25000;
        ecc_cycles = 0;
      end
      default: ;
    endcase
`ifdef AK_E2E_BACKDOOR
    void'($value$plusargs("store_path=%s", ecc_store_path));
    void'($value$plusargs("desc_path=%s", ecc_desc_path));
    void'($value$plusargs("mask_path=%s", ecc_mask_path));
    void'($value$plusargs("xlt_path=%s", ecc_xlt_path));
`endif
  endtask

`ifdef AK_E2E_BACKDOOR
  string ecc_store_path = "";
  string ecc_desc_path = "";
  string ecc_mask_path = "";
  string ecc_xlt_path = "";

  typedef struct {
    string      memory;
    string      path;
    int         address;
    int         logged;
    int         flips;
    string      tag;
    bit [71:0]  original;
    bit [71:0]  flipped;
  } ecc_upset_t;

  ecc_upset_t ecc_upsets[$];

  task automatic ecc_peek(input string path, input int address, output bit [71:0] word);
    bit [95:0] raw;
    int size;
    if (path == "tb_ak_pdc.") fail("backdoor path not given, see the test's plusargs");
    size = ak_e2e_peek(path, address, raw);
    if (size == 0) fail($sformatf("memory %s not found", path));
    if (size != 72) fail($sformatf("memory %s has %0d-bit words, 72 expected", path, size));
    word = raw[71:0];
  endtask

  function automatic string ecc_bank_path(string path, int bank);
    return trig_path(path, "[B]", bank);
  endfunction

  // Flip one or two bits between low and high of a word, and log the upset
  task automatic ecc_flip(string memory, string path, int address, int logged, int flips, int low, int high,
                          string tag);
    ecc_upset_t upset;
    bit [71:0] word, check;
    bit [71:0] mask = '0;
    int first, second;
    ecc_peek(path, address, word);
    first = low + upset_random.draw(high - low + 1);
    mask[first] = 1'b1;
    if (flips == 2) begin
      do second = low + upset_random.draw(high - low + 1); while (second == first);
      mask[second] = 1'b1;
    end
    logger.upset(memory, logged, mask, word[63:0]);
    void'(ak_e2e_poke(path, address, {24'h0, word ^ mask}));
    ecc_peek(path, address, check);
    if (check != (word ^ mask)) fail($sformatf("backdoor write of %s word %0d had no effect", path, address));
    upset.memory = memory;
    upset.path = path;
    upset.address = address;
    upset.logged = logged;
    upset.flips = flips;
    upset.tag = tag;
    upset.original = word;
    upset.flipped = word ^ mask;
    ecc_upsets.push_back(upset);
    ecc_note($sformatf("U %0d %s %0d %0d %s %018x %018x", now(), memory, logged, flips, tag, word, word ^ mask));
    $display("[tb] %0d-bit upset in %s word %0d (%s) at cycle %0d", flips, memory, logged, tag, now());
  endtask

  // Note every upset word of one memory as it reads now
  task automatic ecc_note_words(string memory);
    bit [71:0] word;
    foreach (ecc_upsets[i]) begin
      if (ecc_upsets[i].memory != memory) continue;
      ecc_peek(ecc_upsets[i].path, ecc_upsets[i].address, word);
      ecc_note($sformatf("M %0d %s %0d %s %018x", now(), memory, ecc_upsets[i].logged, ecc_upsets[i].tag, word));
    end
  endtask

  // Store word of a page slot
  task automatic ecc_flip_page(int page, int slot, int flips, int low, int high, string tag);
    int bank = page / 1024, address = 4 * (page % 1024) + slot;
    ecc_flip("store", ecc_bank_path(ecc_store_path, bank), address, bank * 4096 + address, flips, low, high, tag);
  endtask

  // A free page still as the sweep left it: link to the next page of its list, zero data
  task automatic ecc_page_swept(input int list, input int position, output bit swept);
    bit [71:0] word;
    int page = ecc_list_page(list, position);
    swept = 1'b1;
    for (int slot = 0; slot < 4; slot++) begin
      ecc_peek(ecc_bank_path(ecc_store_path, page / 1024), 4 * (page % 1024) + slot, word);
      if (slot == 0 && position < 1023 && word[63:0] != 64'(ecc_list_page(list, position + 1))) swept = 1'b0;
      if (slot != 0 && word[63:0] != 0) swept = 1'b0;
    end
  endtask

  task automatic ecc_require_swept(int list, int first, int last);
    bit swept;
    for (int position = first; position <= last; position++) begin
      ecc_page_swept(list, position, swept);
      if (!swept)
        fail($sformatf("page %0d at position %0d of free list %0d is not as the sweep builds it",
                       ecc_list_page(list, position), position, list));
    end
  endtask

  // Mask word of a device, column and row group, by its table index
  function automatic int ecc_mask_address(int index);
    return (index / 512) * 128 + index % 128;
  endfunction

  task automatic ecc_flip_mask(int index, int flips, string tag);
    ecc_flip("mask", ecc_bank_path(ecc_mask_path, (index / 128) % 4), ecc_mask_address(index), index, flips, 0, 63,
             tag);
  endtask

  // Table index of the mask word at an address of a bank
  function automatic int ecc_mask_index(int bank, int address);
    return (address / 128) * 512 + bank * 128 + address % 128;
  endfunction

  // Poll the error log for a number of cycles
  task automatic ecc_poll(longint cycles, int every);
    longint stop_at = now() + cycles;
    while (now() < stop_at) begin
      repeat (every) @(posedge clk);
      ecc_drain_log();
    end
  endtask

  // Upsets the scrubber reads first: free pages far down their lists, descriptors of crossings not yet
  // closed, and translator and mask words of devices that no driven link sends
  task automatic ecc_scrub_upsets();
    int entries[$];
    int entry;

    // Store: links and record slots of pages the writer does not reach in this run
    ecc_require_swept(0, 960, 1023);
    ecc_require_swept(1, 960, 1023);
    ecc_require_swept(2, 960, 1023);
    ecc_require_swept(3, 960, 1023);
    for (int list = 0; list < 4; list++) begin
      ecc_flip_page(ecc_list_page(list, 964 + 4 * list + list), 0, 1, 0, 11, "link");
      ecc_flip_page(ecc_list_page(list, 984 + 4 * list + (list + 1) % 4), 1 + list % 3, 1, 0, 63, "slot");
    end
    ecc_flip_page(ecc_list_page(0, 1000), 2, 1, 64, 71, "check");
    ecc_flip_page(ecc_list_page(2, 1005), 3, 2, 0, 63, "slot");
    ecc_flip_page(ecc_list_page(3, 1014), 0, 2, 0, 11, "link");

    // Descriptors first written by the close of crossing 900 or later
    entry = 900 + upset_random.draw(30);
    entries.push_back(entry);
    entries.push_back(entry + 31 + upset_random.draw(30));
    entries.push_back(entry + 62 + upset_random.draw(30));
    ecc_flip("desc", trig_path(ecc_desc_path, "[X]", 0), entries[0], entries[0], 1, 0, 63, "entry");
    ecc_flip("desc", trig_path(ecc_desc_path, "[X]", 0), entries[1], entries[1], 1, 0, 63, "entry");
    ecc_flip("desc", trig_path(ecc_desc_path, "[X]", 0), entries[2], entries[2], 2, 0, 63, "entry");

    // Translator copies: devices 16 to 63
    entry = 512 + upset_random.draw(1536);
    ecc_flip("xlt0", trig_path(ecc_xlt_path, "[C]", 0), entry, entry, 1, 0, 63, "entry");
    entry = 512 + upset_random.draw(768);
    ecc_flip("xlt1", trig_path(ecc_xlt_path, "[C]", 1), entry, entry, 1, 0, 63, "entry");
    entry = 1280 + upset_random.draw(768);
    ecc_flip("xlt1", trig_path(ecc_xlt_path, "[C]", 1), entry, entry, 2, 0, 63, "entry");

    // Mask banks 2 and 3, devices 16 to 63
    ecc_flip_mask(ecc_mask_index(2, 512 + upset_random.draw(1536)), 1, "entry");
    ecc_flip_mask(ecc_mask_index(3, 512 + upset_random.draw(768)), 1, "entry");
    ecc_flip_mask(ecc_mask_index(3, 1280 + upset_random.draw(768)), 2, "entry");
  endtask

  // Cycle at which a mask word next changes, or -1 after the given number of cycles
  task automatic ecc_watch_mask(input int bank, input int addresses[$], input longint cycles,
                                output longint changed_at, output int which);
    bit [71:0] seen[$], word;
    longint stop_at = now() + cycles;
    changed_at = -1;
    which = -1;
    foreach (addresses[i]) begin
      ecc_peek(ecc_bank_path(ecc_mask_path, bank), addresses[i], word);
      seen.push_back(word);
    end
    while (now() < stop_at && changed_at < 0) begin
      @(negedge clk);
      foreach (addresses[i]) begin
        ecc_peek(ecc_bank_path(ecc_mask_path, bank), addresses[i], word);
        if (word != seen[i] && changed_at < 0) begin
          changed_at = now();
          which = i;
        end
      end
    end
  endtask

  // A table write timed into the gap between the scrub read of a word and its write-back. Each try places
  // a corrected upset on a leader word and one on the target two words later. The leader's write-back
  // times the target's, and each try issues the write at another offset before it.
  task automatic ecc_scrub_drop(int bank, int tries);
    int addresses[$], position, leader, target, which;
    longint changed_at, started, lag, landing, position_at;
    bit [71:0] word;
    logic [63:0] written, value;
    logic [31:0] status;

    // Latency of a table write to the RAM
    addresses = '{1900};
    written = apb_random.next64();
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_MASK), 4'h0, 24'(ecc_mask_index(bank, 1900))});
    write_register(AK_REG_TBL_WDATA_LO, written[31:0]);
    fork
      ecc_watch_mask(bank, addresses, 200, changed_at, which);
      begin
        @(posedge clk);
        started = now();
        write_register(AK_REG_TBL_WDATA_HI, written[63:32]);
      end
    join
    if (changed_at < 0) fail("a mask table write never reached the RAM");
    lag = changed_at - started;
    ecc_note($sformatf("V drop_write_lag %0d", lag));
    $display("[tb] mask table write reaches the RAM %0d cycles after its last transfer starts", lag);

    // Find the scrubber with leaders spread over the bank
    addresses.delete();
    for (int address = 512; address < 2048; address += 64) begin
      ecc_flip_mask(ecc_mask_index(bank, address), 1, "locate");
      addresses.push_back(address);
    end
    ecc_watch_mask(bank, addresses, 6000, changed_at, which);
    if (changed_at < 0) fail($sformatf("no scrub write-back in mask bank %0d within 6,000 cycles", bank));
    position = addresses[which];
    position_at = changed_at;
    $display("[tb] mask bank %0d scrubbed word %0d at cycle %0d", bank, position, changed_at);

    for (int attempt = 0; attempt < tries; attempt++) begin
      int offset = attempt - 2;
      bit [71:0] history[$];
      ecc_drain_log();

      // Leader well ahead of the scrubber, off the locator words
      leader = position + int'((now() - position_at) / 8) + 24;
      if (leader % 64 == 0 || (leader + 2) % 64 == 0 || (leader + 1) % 64 == 0) leader += 3;
      if (leader + 2 >= 2048) leader = 517;
      target = leader + 2;
      ecc_flip_mask(ecc_mask_index(bank, leader), 1, "lead");
      ecc_flip_mask(ecc_mask_index(bank, target), 1, "drop");
      written = apb_random.next64() | 64'h1;
      write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_MASK), 4'h0, 24'(ecc_mask_index(bank, target))});
      write_register(AK_REG_TBL_WDATA_LO, written[31:0]);
      addresses = '{leader};
      ecc_watch_mask(bank, addresses, 20000, changed_at, which);
      if (changed_at < 0) fail($sformatf("mask bank %0d word %0d never written back", bank, leader));

      // Write so that it reaches the RAM offset cycles before the target's write-back would
      landing = changed_at + 16 - offset;
      do @(posedge clk); while (now() + lag < landing);
      started = now();
      fork
        write_register(AK_REG_TBL_WDATA_HI, written[63:32]);
        begin
          for (int cycle = 0; cycle < 40; cycle++) begin
            @(negedge clk);
            ecc_peek(ecc_bank_path(ecc_mask_path, bank), target, word);
            if (history.size() == 0 || word != history[history.size() - 1]) history.push_back(word);
          end
        end
      join
      trig_read_table(AK_TBL_MASK, ecc_mask_index(bank, target), value);
      read_register(AK_REG_TBL_STATUS, status);
      begin
        string text = $sformatf("D %0d %0d %0d %0d %0d %016x %016x %0d", attempt, offset,
                                ecc_mask_index(bank, target), changed_at, started, written, value, status[1:0]);
        foreach (history[i]) text = {text, $sformatf(" %018x", history[i])};
        ecc_note(text);
      end
      position = target;
      position_at = changed_at + 16;
    end
    ecc_drain_log();
  endtask

  task automatic ecc_scrub();
    longint placed;
    ecc_drain_log();
    ecc_note_counters("before");
    ecc_note($sformatf("P %0d upsets", now()));
    ecc_scrub_upsets();
    placed = now();
    ecc_scrub_drop(1, 12);
    ecc_note($sformatf("P %0d drop_done", now()));

    // Descriptors after one pass of 1,024 words, tables after 2,048, store banks after 4,096
    ecc_poll(placed + 12000 - now(), 500);
    ecc_note_words("desc");
    ecc_poll(placed + 24000 - now(), 500);
    ecc_note_words("xlt0");
    ecc_note_words("xlt1");
    ecc_note_words("mask");
    ecc_poll(placed + 42000 - now(), 500);
    ecc_note_words("store");

    // Stop the scrubber, so the doubles are read no more, and collect the rest of the log
    write_register(AK_REG_SCRUB, 32'h0008_0000);
    repeat (200) @(posedge clk);
    ecc_drain_log();
    ecc_note_counters("after");
    ecc_note($sformatf("P %0d end", now()));
  endtask

  // Position after the last page of a list that the writer has written, or -1 when that is past 990.
  // The writer takes buffered pages out of order, so a popped page can still look swept below it.
  task automatic ecc_list_head(input int list, output int position);
    bit swept;
    position = 0;
    for (int candidate = 0; candidate < 1000; candidate++) begin
      ecc_page_swept(list, candidate, swept);
      if (!swept) position = candidate + 1;
    end
    if (position > 990) position = -1;
  endtask

  // Free-list links: singles and doubles on pages a few pops ahead of each list head. Pages in the
  // buffer still look swept, so a head is at most eight positions past the last written page.
  task automatic ecc_free_first();
    logic [31:0] used;
    int first[4];
    read_register(AK_REG_STORE_USED, used);
    ecc_note($sformatf("V start_used %0d", used));

    // Use the backdoor between clock edges. At a rising edge the order against the store's own
    // read or write of a word at that edge is not defined.
    @(negedge clk);
    for (int list = 0; list < 4; list++) begin
      bit [71:0] word;
      ecc_list_head(list, first[list]);
      ecc_note($sformatf("H first %0d %0d", list, first[list]));
      if (first[list] < 0 || first[list] > 960) fail($sformatf("free list %0d has no page left as the sweep built it", list));
      ecc_require_swept(list, first[list], first[list] + 30);
      ecc_peek(ecc_bank_path(ecc_store_path, ecc_list_page(list, 1023) / 1024), 4 * (ecc_list_page(list, 1023) % 1024),
               word);
      ecc_note($sformatf("T %0d %0d %018x", list, ecc_list_page(list, 1023), word));
    end
    for (int list = 0; list < 4; list++)
      ecc_flip_page(ecc_list_page(list, first[list] + 10 + list), 0, 1, 0, 11,
                    $sformatf("list%0d_%0d", list, first[list] + 10 + list));
    ecc_flip_page(ecc_list_page(1, first[1] + 18), 0, 2, 0, 11, $sformatf("list1_%0d", first[1] + 18));
    ecc_flip_page(ecc_list_page(3, first[3] + 20), 0, 2, 0, 11, $sformatf("list3_%0d", first[3] + 20));
    ecc_note($sformatf("R %0d", (1023 - (first[1] + 18)) + (1023 - (first[3] + 20))));
  endtask

  // Doubles a few pops ahead on the two lists left, after frees have been spliced onto them
  task automatic ecc_free_second();
    @(negedge clk);
    for (int list = 0; list < 4; list++) begin
      int position;
      ecc_list_head(list, position);
      ecc_note($sformatf("H second %0d %0d", list, position));
      if (list % 2 == 1) continue;
      if (position < 0 || position > 960) begin
        problem($sformatf("free list %0d has no page left as the sweep built it at crossing %0d", list,
                          timing.crossing));
        continue;
      end
      ecc_require_swept(list, position, position + 20);
      ecc_flip_page(ecc_list_page(list, position + 14), 0, 2, 0, 11, $sformatf("list%0d_%0d", list, position + 14));
    end
  endtask

  typedef struct {
    int        crossing;
    int        head;
    int        tail;
    int        count;
    bit [71:0] word;
  } ecc_chain_t;

  ecc_chain_t ecc_chains[$];

  task automatic ecc_peek_link(input int page, output bit [71:0] word);
    ecc_peek(ecc_bank_path(ecc_store_path, page / 1024), 4 * (page % 1024), word);
  endtask

  // Every closed chain and the first word of its head page, taken before any chain is freed. A splice
  // onto a chain's head rewrites that word, and later closes overwrite the descriptors.
  task automatic ecc_free_snapshot();
    bit [71:0] entry;
    ecc_chains.delete();
    @(negedge clk);
    for (int index = 0; index < 1024; index++) begin
      ecc_chain_t chain;
      ecc_peek(trig_path(ecc_desc_path, "[X]", 0), index, entry);
      if (!entry[63] || entry[49:36] == 0) continue;
      chain.crossing = int'({entry[62:61], 10'(index)});
      chain.head = int'(entry[11:0]);
      chain.tail = int'(entry[23:12]);
      chain.count = int'(entry[49:36]);
      ecc_peek_link(chain.head, chain.word);
      ecc_chains.push_back(chain);
    end
    ecc_note($sformatf("V snapshot_chains %0d", ecc_chains.size()));
    $display("[tb] %0d closed chains noted before the first free", ecc_chains.size());
  endtask

  // Head words of the noted chains as they read now
  task automatic ecc_note_chains();
    bit [71:0] word;
    foreach (ecc_chains[i]) begin
      ecc_peek_link(ecc_chains[i].head, word);
      ecc_note($sformatf("C %0d %0d %0d %0d %018x %018x", ecc_chains[i].crossing, ecc_chains[i].head,
                         ecc_chains[i].tail, ecc_chains[i].count, ecc_chains[i].word, word));
    end
  endtask

  task automatic ecc_free_states(string tag);
    logic [31:0] value;
    ecc_note_register({tag, "_used"}, AK_REG_STORE_USED);
    ecc_note_register({tag, "_retired"}, AK_REG_RETIRED);
    ecc_note_register({tag, "_full_drops"}, AK_REG_FULL_DROPS);
    read_register(AK_REG_STATUS, value);
    ecc_note($sformatf("V %s_status_retired %0d", tag, value[AK_STATUS_RETIRED]));
    read_register(AK_REG_IRQ_STATUS, value);
    ecc_note($sformatf("V %s_irq_retired %0d", tag, value[AK_IRQ_RETIRED]));
    ecc_note_counters(tag);
  endtask

  task automatic ecc_free_crossing(int crossing);
    if (crossing % 5 == 0) ecc_drain_log();
    if (crossing == ecc_start) begin
      ecc_note($sformatf("P %0d first", now()));
      ecc_free_first();
    end
    if (crossing == ecc_start + 200) ecc_free_states("first");
    if (crossing == latency - 10) ecc_free_snapshot();
    if (crossing == latency + 150) begin
      ecc_free_states("second_before");
      ecc_note($sformatf("P %0d second", now()));
      ecc_free_second();
    end
    if (crossing == latency + 250) begin
      bit [71:0] word;

      // Quiet tail: every chain expires, and frees that find every list retired are quarantined
      for (int link = 0; link < 16; link++) link_mean[link] = 0.0;
      ->configure_links;
      ecc_note($sformatf("P %0d tail", now()));
      for (int step = 0; step < latency + 30; step += 5) begin
        crossing_wait(5);
        ecc_drain_log();
      end
      ecc_drain_log();
      ecc_free_states("end");
      @(negedge clk);
      for (int list = 0; list < 4; list++) begin
        ecc_peek(ecc_bank_path(ecc_store_path, ecc_list_page(list, 1023) / 1024), 4 * (ecc_list_page(list, 1023) % 1024),
                 word);
        ecc_note($sformatf("T %0d %0d %018x", list, ecc_list_page(list, 1023), word));
      end
      ecc_note_chains();
      ecc_note($sformatf("P %0d end", now()));
    end
  endtask

  // Port writes that land between a store scrub read and its write-back. Every page that the free-list
  // manager pops for the writer's buffer is written by the writer soon after, slot 0 when the page is taken
  // and the other slots as the crossing's next records arrive. A single upset is placed on every such slot
  // that is still unwritten when a scrubber is about to read it, so each record write that follows a scrub
  // read of its slot within the write-back's wait meets an upset word. Nothing but the writer reads a slot
  // of a popped page before its record is written, so no crossing sees these upsets.
  localparam int LATE_OWNED_CROSSINGS = 4;
  localparam int LATE_SETTLE = 8;

  bit          late_watch = 1'b0;
  int          late_plants = 0;
  int          late_write_backs = 0;
  int          late_drops = 0;
  int          late_drops_waiting = 0;
  int          late_checked = 0;
  longint      late_written[4][4096];
  logic [63:0] late_data[4][4096];
  longint      late_planted[4][4096];
  logic [63:0] late_original[4][4096];
  longint      late_popped[4][1024];
  int          late_check_bank[$];
  int          late_check_address[$];
  longint      late_check_at[$];

  typedef struct {
    logic [1:0]  state;
    logic [11:0] address;
    bit          read_due;
    bit          dropped;
    bit          dropped_waiting;
    bit          written_back;
  } late_scrub_t;

  // Scrubber of one store bank as it stands in this cycle
  function automatic late_scrub_t late_scrub(int bank);
    late_scrub_t view;
    logic [1:0] state;
    logic [11:0] address;
    logic stale, hit, rvalid, corr, unc, gnt;
    case (bank)
      0: begin
        state = dut.u_sto.u_bank[0].u_scrub.state_q;
        address = dut.u_sto.u_bank[0].u_scrub.addr_q;
        stale = dut.u_sto.u_bank[0].u_scrub.stale_q;
        hit = dut.u_sto.u_bank[0].u_scrub.hit_write;
        rvalid = dut.u_sto.u_bank[0].u_scrub.ak_scrub_rvalid;
        corr = dut.u_sto.u_bank[0].u_scrub.ak_scrub_corr;
        unc = dut.u_sto.u_bank[0].u_scrub.ak_scrub_unc;
        gnt = dut.u_sto.u_bank[0].u_scrub.ak_scrub_gnt;
      end
      1: begin
        state = dut.u_sto.u_bank[1].u_scrub.state_q;
        address = dut.u_sto.u_bank[1].u_scrub.addr_q;
        stale = dut.u_sto.u_bank[1].u_scrub.stale_q;
        hit = dut.u_sto.u_bank[1].u_scrub.hit_write;
        rvalid = dut.u_sto.u_bank[1].u_scrub.ak_scrub_rvalid;
        corr = dut.u_sto.u_bank[1].u_scrub.ak_scrub_corr;
        unc = dut.u_sto.u_bank[1].u_scrub.ak_scrub_unc;
        gnt = dut.u_sto.u_bank[1].u_scrub.ak_scrub_gnt;
      end
      2: begin
        state = dut.u_sto.u_bank[2].u_scrub.state_q;
        address = dut.u_sto.u_bank[2].u_scrub.addr_q;
        stale = dut.u_sto.u_bank[2].u_scrub.stale_q;
        hit = dut.u_sto.u_bank[2].u_scrub.hit_write;
        rvalid = dut.u_sto.u_bank[2].u_scrub.ak_scrub_rvalid;
        corr = dut.u_sto.u_bank[2].u_scrub.ak_scrub_corr;
        unc = dut.u_sto.u_bank[2].u_scrub.ak_scrub_unc;
        gnt = dut.u_sto.u_bank[2].u_scrub.ak_scrub_gnt;
      end
      default: begin
        state = dut.u_sto.u_bank[3].u_scrub.state_q;
        address = dut.u_sto.u_bank[3].u_scrub.addr_q;
        stale = dut.u_sto.u_bank[3].u_scrub.stale_q;
        hit = dut.u_sto.u_bank[3].u_scrub.hit_write;
        rvalid = dut.u_sto.u_bank[3].u_scrub.ak_scrub_rvalid;
        corr = dut.u_sto.u_bank[3].u_scrub.ak_scrub_corr;
        unc = dut.u_sto.u_bank[3].u_scrub.ak_scrub_unc;
        gnt = dut.u_sto.u_bank[3].u_scrub.ak_scrub_gnt;
      end
    endcase
    view.state = state;
    view.address = address;
    view.read_due = state == 2'd1;
    view.dropped = state == 2'd2 && rvalid && corr && !unc && (stale || hit);
    view.dropped_waiting = state == 2'd3 && hit;
    view.written_back = state == 2'd3 && !hit && gnt;
    return view;
  endfunction

  // Note the store writes and pop reads granted in this cycle, as the RAM takes them at the next edge
  task automatic late_note_writes();
    for (int bank = 0; bank < 4; bank++) begin
      if (dut.u_sto.ak_fl_gnt[bank] && !dut.u_sto.ak_fl_we[bank])
        late_popped[bank][dut.u_sto.ak_fl_addr[bank*12+:12] / 4] = now();
      if (dut.u_sto.ak_wrq_gnt[bank] && dut.u_sto.ak_wrq_we[bank]) begin
        late_written[bank][dut.u_sto.ak_wrq_addr[bank*12+:12]] = now();
        late_data[bank][dut.u_sto.ak_wrq_addr[bank*12+:12]] = dut.u_sto.ak_wrq_wdata[bank*64+:64];
      end
      if (dut.u_sto.ak_fl_gnt[bank] && dut.u_sto.ak_fl_we[bank]) begin
        late_written[bank][dut.u_sto.ak_fl_addr[bank*12+:12]] = now();
        late_data[bank][dut.u_sto.ak_fl_addr[bank*12+:12]] = dut.u_sto.ak_fl_wdata[bank*64+:64];
      end
    end
  endtask

  // Place an upset on the slot a scrubber is about to read when it is an unwritten slot of a page popped in
  // the last few crossings. Slot 0 waits until the pop read has returned its link.
  task automatic late_plant(int bank, int address);
    bit [71:0] word;
    longint popped = late_popped[bank][address / 4];
    longint owned = longint'(window + LATE_OWNED_CROSSINGS) * period;
    if (popped == 0 || now() - popped > owned) return;
    if (late_written[bank][address] > popped || late_planted[bank][address] >= popped) return;
    if (address % 4 == 0 && now() - popped < LATE_SETTLE) return;
    ecc_peek(ecc_bank_path(ecc_store_path, bank), address, word);
    late_original[bank][address] = word[63:0];
    word[plant_random.draw(64)] ^= 1'b1;
    void'(ak_e2e_poke(ecc_bank_path(ecc_store_path, bank), address, {24'h0, word}));
    late_planted[bank][address] = now();
    late_plants++;
    ecc_note($sformatf("L %0d plant %0d %0d %0d", now(), bank, address, popped));
  endtask

  // A dropped write-back must leave the port's data in the word
  task automatic late_check_word(int bank, int address);
    bit [71:0] word;
    ecc_peek(ecc_bank_path(ecc_store_path, bank), address, word);
    late_checked++;
    ecc_note($sformatf("W %0d %0d %0d %0d %016x %016x", now(), bank, address, late_written[bank][address],
                       late_original[bank][address], word[63:0]));
    if (late_written[bank][address] < late_planted[bank][address])
      problem($sformatf("store bank %0d word %0d: write-back dropped with no port write after the upset", bank,
                        address));
    else if (word[63:0] != late_data[bank][address])
      problem($sformatf("store bank %0d word %0d holds %016x after a dropped write-back, the port wrote %016x", bank,
                        address, word[63:0], late_data[bank][address]));
  endtask

  always @(negedge clk) begin
    if (late_watch) begin
      late_note_writes();
      for (int bank = 0; bank < 4; bank++) begin
        late_scrub_t view;
        view = late_scrub(bank);
        if (view.read_due) late_plant(bank, int'(view.address));
        if (view.written_back && late_planted[bank][view.address] != 0) late_write_backs++;
        if (view.dropped || view.dropped_waiting) begin
          late_drops++;
          if (view.dropped_waiting) late_drops_waiting++;
          ecc_note($sformatf("L %0d drop %0d %0d %0d", now(), bank, view.address, view.state));
          late_check_bank.push_back(bank);
          late_check_address.push_back(int'(view.address));
          late_check_at.push_back(now() + LATE_SETTLE);
        end
      end
      while (late_check_at.size() != 0 && late_check_at[0] <= now()) begin
        late_check_word(late_check_bank.pop_front(), late_check_address.pop_front());
        void'(late_check_at.pop_front());
      end
    end
  end

  task automatic late_start();
    foreach (late_written[bank, address]) begin
      late_written[bank][address] = 0;
      late_planted[bank][address] = 0;
    end
    foreach (late_popped[bank, index]) late_popped[bank][index] = 0;
    late_watch = 1'b1;
    $display("[tb] upsets on unwritten slots of popped store pages ahead of the scrubber from cycle %0d", now());
  endtask

  task automatic late_finish();
    late_watch = 1'b0;
    while (late_check_at.size() != 0) begin
      late_check_word(late_check_bank.pop_front(), late_check_address.pop_front());
      void'(late_check_at.pop_front());
    end
    ecc_drain_log();
    ecc_note_counters("after");
    $display("[tb] store scrub: %0d upsets placed, %0d written back, %0d write-backs dropped (%0d while waiting), %0d words checked",
             late_plants, late_write_backs, late_drops, late_drops_waiting, late_checked);
    ecc_note($sformatf("V late_plants %0d", late_plants));
    ecc_note($sformatf("V late_write_backs %0d", late_write_backs));
    ecc_note($sformatf("V late_drops %0d", late_drops));
    ecc_note($sformatf("V late_drops_waiting %0d", late_drops_waiting));
    if (late_plants == 0) problem("no upset placed ahead of the store scrubber");
    if (late_drops == 0) problem("no store scrub write-back dropped by a later port write");
    if (late_checked != late_drops) problem("dropped write-backs left unchecked");
  endtask
`else
  task automatic ecc_scrub();
    fail("top_scrub needs the backdoor build (+define+AK_E2E_BACKDOOR)");
  endtask

  task automatic ecc_free_crossing(int crossing);
    fail("top_upsets_free needs the backdoor build (+define+AK_E2E_BACKDOOR)");
  endtask

  task automatic late_start();
    fail("top_scrub_drop needs the backdoor build (+define+AK_E2E_BACKDOOR)");
  endtask

  task automatic late_finish();
  endtask
`endif

  // Called at every crossing of the traffic loop
  task automatic ecc_crossing(int crossing);
    if (crossing == 0) begin
      if (test == "top_scrub" || test == "top_scrub_drop") write_register(AK_REG_SCRUB, 32'h0008_0001);
      else write_register(AK_REG_SCRUB, 32'h0010_0000);
      if (test == "top_scrub_drop") late_start();
    end
    if (test == "top_upsets_free") ecc_free_crossing(crossing);
    else if (test == "top_scrub" && crossing == ecc_start) ecc_scrub();
    else if (test == "top_scrub_drop" && crossing % 5 == 0) ecc_drain_log();
  endtask

  task automatic ecc_finish();
    if (test == "top_scrub_drop") late_finish();
    $fclose(ecc_fd);
    ecc_fd = 0;
  endtask

  task automatic ecc_check();
    run_python("checks of the case", $sformatf(
               "python3 dv/e2e/ak_e2e_ecc_check.py %s --case %s --period %0d --window %0d --full-drops %0d --store-used %0d --retired %0d > %s/ecc_check.log 2>&1",
               folder, test, period, window, full_drops, store_used, retired, folder), {folder, "/ecc_check.log"},
               "^\\[ecc\\]");
  endtask
