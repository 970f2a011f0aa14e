// Shared state of the top-level testbench: the case files and the memory
package gsic_tb_pkg;

  localparam int unsigned BEAT_BYTES = 128;
  localparam int unsigned BEAT_SHIFT = 7;
  localparam int unsigned PAGE_BYTES = 4096;

  typedef logic [1023:0] beat_t;
  typedef logic [127:0] strobe_t;
  typedef logic [127:0] entry_t;

  typedef struct {
    longint unsigned base;
    longint unsigned size;
    bit              writable;
  } region_t;

  typedef struct {
    longint unsigned base;
    longint unsigned size;
    logic [1:0]      resp;
  } error_window_t;

  // Writes into this window get their own B latency
  typedef struct {
    longint unsigned base;
    longint unsigned size;
    int unsigned     latency;
  } slow_window_t;

  // Reads of each beat in the window, over the whole case, lie in
  // [least, most]
  typedef struct {
    longint unsigned base;
    longint unsigned size;
    int unsigned     least;
    int unsigned     most;
  } read_count_t;

  // A write beat of the block, logged once when its burst's data is
  // complete (issued) and again when its B response lands it in memory
  typedef struct {
    longint unsigned cycle;
    longint unsigned address;
    strobe_t         strobe;
    bit              landed;
  } write_record_t;

  typedef struct {
    int unsigned     slot;
    entry_t          entry;
    bit              has_cycles_max;
    longint unsigned cycles_max;
    int unsigned     line;
  } expected_cpl_t;

  // A '# job' comment ahead of llr lines: the job's LLR base and bytes per
  // RE locate the RE of a wrong byte.
  typedef struct {
    string           text;
    bit              located;
    longint unsigned llr;
    longint unsigned re_bytes;
  } job_note_t;

  typedef struct {
    longint unsigned address;
    beat_t           data;
    strobe_t         mask;
    job_note_t       job;
    int unsigned     line;
  } expected_llr_t;

  // Run identity, kept for failure reports
  string case_name = "";
  string case_dir = "";
  int unsigned run_seed = 0;
  longint unsigned cycle = 0;
  int unsigned fw_line = 0;
  string fw_command = "";

  // Last doorbell, so the scoreboard can time jobs itself
  longint unsigned doorbell_cycle = 0;

  // Memory traffic, for the report of a hung run
  int unsigned reads_open = 0;
  int unsigned writes_open = 0;
  longint unsigned last_read_cycle = 0;
  longint unsigned last_write_cycle = 0;
  bit read_offered = 0;

  // Events the firmware model waits for: W beats taken, AW addresses while
  // watched, and write responses held by a wr_slow window
  longint unsigned write_beats_taken = 0;
  bit watch_write_address = 0;
  longint unsigned write_addresses[$];
  int unsigned held_writes_open = 0;
  int unsigned held_writes_answered = 0;

  // Set by reads_open_at_reset: at the next queue reset or rst_n some read
  // burst into the window has had its AR handshake and not its last R beat.
  // Only bursts of at most reads_open_beats beats count, so that the short
  // bursts of the estimate read can be told from the 4-beat bursts of a
  // page-aligned prior stream. The memory counts the bursts into the window
  // and the cycle of the last one's last R beat for the report.
  bit reads_open_armed = 0;
  longint unsigned reads_open_base = 0;
  longint unsigned reads_open_size = 0;
  int unsigned reads_open_beats = 4;
  int unsigned reads_open_issued = 0;
  longint unsigned reads_open_returned = 0;

  // Set by inverse_at_reset: the next queue reset must reach gsic_core
  // between an inv_start and its inv_done. gsic_core's checker decides
  // and clears it.
  bit inverse_at_reset_armed = 0;

  // The cycle in which a queue reset written by firmware stops the issue of
  // reads, for the memory to check at
  bit qreset_stop_pending = 0;
  longint unsigned qreset_stop_cycle = 0;

  // Byte lane of an address in its beat, and the address of the beat
  function automatic int unsigned lane_of(longint unsigned address);
    return int'(address % 64'(BEAT_BYTES));
  endfunction

  function automatic longint unsigned beat_of(longint unsigned address);
    return address - address % 64'(BEAT_BYTES);
  endfunction

  // Named events the checkers count, so that a program can require them
  int unsigned cover_hits[string];

  function automatic void hit(string name);
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  function automatic string traffic_text();
    string offered = read_offered ? string'(" and the next one offered") : string'("");
    return $sformatf(
        "%0d read and %0d write bursts open in the memory, last R beat at cycle %0d%s, last W beat at cycle %0d",
        reads_open,
        writes_open,
        last_read_cycle,
        offered,
        last_write_cycle
    );
  endfunction

  function automatic void fail(string reason);
    $display("FAIL %s: %s", case_name, reason);
    $display("  seed %0d, cycle %0d, firmware line %0d (%s)", run_seed, cycle, fw_line, fw_command);
    $fatal(1, "test failed");
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic void arm_inverse_at_reset();
    if (inverse_at_reset_armed)
      fail("fw.txt: inverse_at_reset again before a queue reset checked it");
    inverse_at_reset_armed = 1;
  endfunction

  function automatic string trim(string text);
    int first = 0;
    int last = text.len() - 1;
    while (first <= last && text[first] inside {" ", "\t"}) first++;
    while (last >= first && text[last] inside {" ", "\t", "\n", 8'd13}) last--;
    if (last < first) return "";
    return text.substr(first, last);
  endfunction

  function automatic string first_word(string text);
    int stop = 0;
    while (stop < text.len() && text[stop] != " " && text[stop] != "\t") stop++;
    return text.substr(0, stop - 1);
  endfunction

  // Reads a whole text file; comment and blank lines come back empty so that
  // line numbers stay true.
  function automatic void read_lines(string path, ref string lines[$], input bit keep_comments);
    int    fd;
    string line;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    forever begin
      if ($feof(fd)) break;
      line = "";
      if ($fgets(line, fd) == 0) break;
      line = trim(line);
      if (line.len() > 0 && line[0] == "#" && !keep_comments) line = "";
      lines.push_back(line);
    end
    $fclose(fd);
  endfunction

  // Hex or decimal number that follows a key word in a line of words
  function automatic bit value_after(string text, string key, bit hex,
                                     output longint unsigned value);
    string words[$];
    int    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " ") begin
        if (i > start) words.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
    for (int w = 0; w + 1 < words.size(); w++) begin
      if (words[w] == key) begin
        if (hex) return $sscanf(words[w+1], "%h", value) == 1;
        return $sscanf(words[w+1], "%d", value) == 1;
      end
    end
    value = 0;
    return 0;
  endfunction

  function automatic logic [1:0] parse_resp(string word, string where);
    if (word == "slverr") return 2'b10;
    if (word == "decerr") return 2'b11;
    fail($sformatf("%s: unknown response '%s'", where, word));
    return 2'b00;
  endfunction

  // Simple 64-bit generator so every random stream is reproducible from
  // the seed alone
  class gsic_random;
    longint unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = 64'h9E37_79B9_7F4A_7C15 * (longint'(seed) + 1) ^ (longint'(stream) << 32) ^ 64'hD1B5_4A32_D192_ED03;
      void'(next());
      void'(next());
    endfunction

    function longint unsigned next();
      longint unsigned mixed;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      return mixed ^ (mixed >> 31);
    endfunction

    // true with the given percent probability
    function bit chance(int unsigned percent);
      return (next() % 100) < 64'(percent);
    endfunction

    function int unsigned below(int unsigned limit);
      return int'(next() % 64'(limit));
    endfunction
  endclass

  // setup.txt
  class gsic_setup;
    int unsigned num_ant = 64;
    int unsigned max_layers = 16;
    int unsigned seed = 1;
    int unsigned rd_latency = 100;
    // Upper end of a per-burst read latency, 0 for a fixed one
    int unsigned rd_latency_max = 0;
    int unsigned wr_latency = 100;
    int unsigned backpressure = 20;
    longint unsigned watchdog = 0;
    logic [7:0] poison = 8'h00;
    bit has_poison = 0;
    bit irq_mode = 0;
    region_t regions[$];
    error_window_t rd_errors[$];
    error_window_t wr_errors[$];
    // Successful beats answered with EXOKAY instead of OKAY
    error_window_t exokay[$];
    slow_window_t wr_slow[$];
    region_t rd_fences[$];
    // Release of the specification the case was written for, printed by the
    // top-level testbench only
    /* verilator lint_off UNUSEDSIGNAL */
    string spec_release = "1.0.1";
    /* verilator lint_on UNUSEDSIGNAL */
    read_count_t rd_counts[$];
    // Prior streams that a SOFT job overwrites in place
    region_t in_place[$];
    // Percent of the program's plain register writes whose B response the
    // firmware model holds back while it goes on to the next write, and the
    // range the hold is drawn from
    int unsigned held_b_percent = 0;
    int unsigned held_b_least = 0;
    int unsigned held_b_most = 0;

    function void parse(string path);
      string           lines   [$];
      string           key;
      string           word;
      string           where;
      longint unsigned base;
      longint unsigned size;
      longint unsigned value;
      int              count;
      int              split;
      bit              valid;
      region_t         region;
      error_window_t   window;
      slow_window_t    slow;
      read_count_t     counted;
      longint unsigned least;
      read_lines(path, lines, 0);
      foreach (lines[i]) begin
        if (lines[i] == "") continue;
        where = $sformatf("setup.txt line %0d", i + 1);
        key   = first_word(lines[i]);
        case (key)
          "seed", "rd_latency", "rd_latency_max", "wr_latency", "backpressure", "watchdog", "irq": begin
            count = $sscanf(lines[i], "%s %d", word, value);
            if (count != 2) fail($sformatf("%s: expected '%s N'", where, key));
            case (key)
              "seed":           seed = int'(value);
              "rd_latency":     rd_latency = int'(value);
              "rd_latency_max": rd_latency_max = int'(value);
              "wr_latency":     wr_latency = int'(value);
              "backpressure":   backpressure = int'(value);
              "watchdog":       watchdog = value;
              default:          irq_mode = (value != 0);
            endcase
          end
          "build": begin
            count = $sscanf(lines[i], "%s %s", word, key);
            split = 0;
            for (int c = 1; c + 1 < key.len(); c++) if (key[c] == "x") split = c;
            valid = count == 2 && split != 0;
            valid = valid && $sscanf(key.substr(0, split - 1), "%d", base) == 1;
            valid = valid && $sscanf(key.substr(split + 1, key.len() - 1), "%d", size) == 1;
            if (!valid) fail($sformatf("%s: expected 'build NUM_ANTxMAX_LAYERS'", where));
            num_ant    = int'(base);
            max_layers = int'(size);
          end
          "poison": begin
            count = $sscanf(lines[i], "%s %h", word, value);
            if (count != 2 || value > 255) fail($sformatf("%s: expected 'poison BYTE'", where));
            poison     = value[7:0];
            has_poison = 1;
          end
          "region": begin
            count = $sscanf(lines[i], "%s %h %h %s", word, base, size, key);
            if (count != 4 || !(key == "r" || key == "rw"))
              fail($sformatf("%s: expected 'region BASE SIZE r|rw'", where));
            region.base     = base;
            region.size     = size;
            region.writable = (key == "rw");
            regions.push_back(region);
          end
          "rd_error", "wr_error": begin
            count = $sscanf(lines[i], "%s %h %h %s", word, base, size, key);
            if (count != 4) fail($sformatf("%s: expected '%s BASE SIZE RESP'", where, word));
            window.base = base;
            window.size = size;
            window.resp = parse_resp(key, where);
            if (word == "rd_error") rd_errors.push_back(window);
            else wr_errors.push_back(window);
          end
          "exokay": begin
            count = $sscanf(lines[i], "%s %h %h", word, base, size);
            if (count != 3) fail($sformatf("%s: expected 'exokay BASE SIZE'", where));
            window.base = base;
            window.size = size;
            window.resp = 2'b01;
            exokay.push_back(window);
          end
          "wr_slow": begin
            count = $sscanf(lines[i], "%s %h %h %d", word, base, size, value);
            if (count != 4 || value == 0)
              fail($sformatf("%s: expected 'wr_slow BASE SIZE CYCLES'", where));
            slow.base    = base;
            slow.size    = size;
            slow.latency = int'(value);
            wr_slow.push_back(slow);
          end
          "rd_fence": begin
            count = $sscanf(lines[i], "%s %h %h", word, base, size);
            if (count != 3) fail($sformatf("%s: expected 'rd_fence BASE SIZE'", where));
            region.base     = base;
            region.size     = size;
            region.writable = 0;
            rd_fences.push_back(region);
          end
          "release": begin
            count = $sscanf(lines[i], "%s %s", word, key);
            if (count != 2 || !(key == "1.0.1" || key == "1.1" || key == "1.2"))
              fail($sformatf("%s: expected 'release 1.0.1|1.1|1.2'", where));
            spec_release = key;
          end
          "rd_count": begin
            count = $sscanf(lines[i], "%s %h %h %d %d", word, base, size, least, value);
            if (count != 5 || least > value || base % 64'(BEAT_BYTES) != 0 || size % 64'(BEAT_BYTES) != 0)
              fail($sformatf("%s: expected 'rd_count BASE SIZE LEAST MOST' in whole beats", where));
            counted.base  = base;
            counted.size  = size;
            counted.least = int'(least);
            counted.most  = int'(value);
            rd_counts.push_back(counted);
          end
          "held_b": begin
            count = $sscanf(lines[i], "%s %d %d %d", word, value, least, size);
            if (count != 4 || value > 100 || least == 0 || least > size)
              fail($sformatf(
                   "%s: expected 'held_b PERCENT LEAST MOST' with 1 <= LEAST <= MOST", where));
            held_b_percent = int'(value);
            held_b_least   = int'(least);
            held_b_most    = int'(size);
          end
          "in_place": begin
            count = $sscanf(lines[i], "%s %h %h", word, base, size);
            if (count != 3 || base % 64'(BEAT_BYTES) != 0 || size % 64'(BEAT_BYTES) != 0)
              fail($sformatf("%s: expected 'in_place BASE SIZE' in whole beats", where));
            region.base     = base;
            region.size     = size;
            region.writable = 1;
            in_place.push_back(region);
          end
          default: fail($sformatf("%s: unknown key '%s'", where, key));
        endcase
      end
      if (regions.size() == 0) fail("setup.txt declares no region");
      if (watchdog == 0) fail("setup.txt gives no watchdog");
      if (!has_poison) fail("setup.txt gives no poison byte");
      if (backpressure > 100) fail("setup.txt: backpressure above 100 percent");
      if (rd_latency_max != 0 && rd_latency_max < rd_latency)
        fail("setup.txt: rd_latency_max below rd_latency");
    endfunction
  endclass

  // expect.txt
  class gsic_expect;
    expected_cpl_t cpls[$];
    expected_llr_t llrs[$];

    function void parse(string path);
      string           lines   [$];
      string           word;
      string           where;
      job_note_t       job;
      longint unsigned slot;
      longint unsigned limit;
      longint unsigned address;
      entry_t          entry;
      beat_t           data;
      strobe_t         mask;
      int              count;
      int              target;
      expected_cpl_t   cpl;
      expected_llr_t   llr;
      read_lines(path, lines, 1);
      job.text    = "";
      job.located = 0;
      foreach (lines[i]) begin
        if (lines[i] == "") continue;
        where = $sformatf("expect.txt line %0d", i + 1);
        if (lines[i][0] == "#") begin
          if (lines[i].len() > 5 && lines[i].substr(0, 4) == "# job") begin
            job.text = lines[i].substr(2, lines[i].len() - 1);
            job.located = value_after(job.text, "llr", 1, job.llr) &&
                value_after(job.text, "re_bytes", 0, job.re_bytes) && job.re_bytes != 0;
          end
          continue;
        end
        word = first_word(lines[i]);
        case (word)
          "cpl": begin
            count = $sscanf(lines[i], "%s %h %h", word, slot, entry);
            if (count != 3) fail($sformatf("%s: expected 'cpl SLOT HEX32'", where));
            cpl.slot           = int'(slot);
            cpl.entry          = entry;
            cpl.has_cycles_max = 0;
            cpl.cycles_max     = 0;
            cpl.line           = i + 1;
            cpls.push_back(cpl);
          end
          "cycles_max": begin
            count = $sscanf(lines[i], "%s %h %d", word, slot, limit);
            if (count != 3) fail($sformatf("%s: expected 'cycles_max SLOT N'", where));
            // Attach to the latest entry of that slot read so far.
            target = -1;
            for (int c = cpls.size() - 1; c >= 0; c--) begin
              if (64'(cpls[c].slot) == slot) begin
                target = c;
                break;
              end
            end
            if (target < 0) fail($sformatf("%s: no cpl line for slot %0h above", where, slot));
            cpls[target].has_cycles_max = 1;
            cpls[target].cycles_max     = limit;
          end
          "llr": begin
            count = $sscanf(lines[i], "%s %h %h %h", word, address, data, mask);
            if (count != 4) fail($sformatf("%s: expected 'llr BASE DATA MASK'", where));
            if (lane_of(address) != 0) fail($sformatf("%s: llr address not beat aligned", where));
            llr.address = address;
            llr.data    = data;
            llr.mask    = mask;
            llr.job     = job;
            llr.line    = i + 1;
            llrs.push_back(llr);
          end
          default: fail($sformatf("%s: unknown key '%s'", where, word));
        endcase
      end
    endfunction
  endclass

  // Sparse memory of 128-byte beats. A beat never written reads as the
  // poison byte inside rw regions and zero elsewhere, which is the same as
  // filling the rw regions before memory.hex is loaded.
  class gsic_memory;
    beat_t beats[longint unsigned];
    region_t regions[$];
    logic [7:0] poison;
    write_record_t write_log[$];
    read_count_t rd_counts[$];
    region_t in_place[$];
    // Beats of rd_count windows issued on AR, by beat address
    int unsigned reads_issued[longint unsigned];
    // Beats of in-place streams whose R beat was taken and that no AW has
    // covered since
    bit read_not_written[longint unsigned];
    // Beats of in-place streams with a read burst between its AR handshake
    // and the R beat of that beat, and beats the block has issued a write
    // for since firmware last wrote them
    int unsigned in_place_open[longint unsigned];
    bit written_in_place[longint unsigned];

    function void configure(gsic_setup setup);
      regions   = setup.regions;
      poison    = setup.poison;
      rd_counts = setup.rd_counts;
      in_place  = setup.in_place;
    endfunction

    function bit counted(longint unsigned address);
      foreach (rd_counts[w])
      if (address >= rd_counts[w].base && address < rd_counts[w].base + rd_counts[w].size) return 1;
      return 0;
    endfunction

    function bit overwritten_in_place(longint unsigned address);
      foreach (in_place[w])
      if (address >= in_place[w].base && address < in_place[w].base + in_place[w].size) return 1;
      return 0;
    endfunction

    // On the AR handshake, beat by beat
    function void count_read(longint unsigned address);
      if (!counted(address)) return;
      if (reads_issued.exists(address)) reads_issued[address]++;
      else reads_issued[address] = 1;
    endfunction

    // On the AR handshake: an in-place beat is read only before the block
    // writes it. The prior stream and the estimate read both take the beat
    // before its LLR beat is issued, and neither reads it again.
    function void open_read(longint unsigned address, longint unsigned burst);
      if (!overwritten_in_place(address)) return;
      if (written_in_place.exists(address))
        fail($sformatf(
             "read burst at %h: beat %h of an in-place prior stream is read after the block issued its LLR write",
             burst,
             address
             ));
      if (in_place_open.exists(address)) in_place_open[address]++;
      else in_place_open[address] = 1;
    endfunction

    // On the R handshake
    function void take_read(longint unsigned address);
      if (!overwritten_in_place(address)) return;
      read_not_written[address] = 1;
      if (in_place_open.exists(address) && in_place_open[address] != 0) in_place_open[address]--;
    endfunction

    // When AWVALID rises: an LLR beat written over the priors needs the R
    // data of that beat taken first, and every read of it that is under way
    // finished (interface specification, In place).
    function void check_in_place_write(longint unsigned address, longint unsigned burst);
      if (!overwritten_in_place(address)) return;
      if (!read_not_written.exists(address) || !read_not_written[address])
        fail($sformatf(
             "write burst at %h: AWVALID rose for beat %h of an in-place prior stream before the R data of its prior beat was taken",
             burst,
             address
             ));
      if (in_place_open.exists(address) && in_place_open[address] != 0)
        fail($sformatf(
             "write burst at %h: AWVALID rose for beat %h of an in-place prior stream while a read of that beat was still under way",
             burst,
             address
             ));
      read_not_written[address] = 0;
      written_in_place[address] = 1;
    endfunction

    // rst_n abandons the reads in flight, and the memory with it
    function void forget_reads_in_flight();
      read_not_written.delete();
      in_place_open.delete();
    endfunction

    // Read counts of the rd_count windows against their bounds
    function int unsigned check_read_counts();
      int unsigned checked = 0;
      int unsigned reads;
      foreach (rd_counts[w]) begin
        for (
            longint unsigned beat = rd_counts[w].base;
            beat < rd_counts[w].base + rd_counts[w].size;
            beat += 64'(BEAT_BYTES)
        ) begin
          reads = reads_issued.exists(beat) ? reads_issued[beat] : 0;
          checked++;
          if (reads < rd_counts[w].least || reads > rd_counts[w].most)
            fail($sformatf(
                 "prior beat %h read %0d times, expected %0d to %0d (setup.txt rd_count %h %h)",
                 beat,
                 reads,
                 rd_counts[w].least,
                 rd_counts[w].most,
                 rd_counts[w].base,
                 rd_counts[w].size
                 ));
        end
      end
      return checked;
    endfunction

    function beat_t initial_beat(longint unsigned address);
      beat_t           beat = '0;
      longint unsigned first;
      longint unsigned stop;
      foreach (regions[r]) begin
        if (!regions[r].writable) continue;
        first = (regions[r].base > address) ? regions[r].base : address;
        stop  = regions[r].base + regions[r].size;
        if (stop > address + 64'(BEAT_BYTES)) stop = address + 64'(BEAT_BYTES);
        for (longint unsigned b = first; b < stop; b++) beat[8*lane_of(b)+:8] = poison;
      end
      return beat;
    endfunction

    function beat_t read_beat(longint unsigned address);
      longint unsigned key = address >> BEAT_SHIFT;
      if (beats.exists(key)) return beats[key];
      return initial_beat(key << BEAT_SHIFT);
    endfunction

    function void write_beat(longint unsigned address, beat_t data, strobe_t strobe);
      longint unsigned key = address >> BEAT_SHIFT;
      beat_t           beat = read_beat(address);
      for (int b = 0; b < BEAT_BYTES; b++) if (strobe[b]) beat[8*b+:8] = data[8*b+:8];
      beats[key] = beat;
    endfunction

    // Writes by the block, kept for the scoreboard
    function void log_write(longint unsigned address, strobe_t strobe, bit landed);
      write_record_t record;
      record.cycle   = cycle;
      record.address = address;
      record.strobe  = strobe;
      record.landed  = landed;
      write_log.push_back(record);
    endfunction

    function void block_write(longint unsigned address, beat_t data, strobe_t strobe);
      write_beat(address, data, strobe);
      log_write(address, strobe, 1);
    endfunction

    function logic [7:0] read_byte(longint unsigned address);
      beat_t beat = read_beat(address);
      return beat[8*lane_of(address)+:8];
    endfunction

    // Firmware's writes, which may restore the priors of an in-place stream
    function void write_byte(longint unsigned address, logic [7:0] value);
      beat_t   data = '0;
      strobe_t strobe = '0;
      written_in_place.delete(beat_of(address));
      data[8*lane_of(address)+:8] = value;
      strobe[lane_of(address)] = 1'b1;
      write_beat(beat_of(address), data, strobe);
    endfunction

    // Every byte of [address, address + length) lies in a region that
    // allows the access.
    function bit covered(longint unsigned address, longint unsigned length, bit need_write);
      longint unsigned position = address;
      longint unsigned stop = address + length;
      bit              moved;
      while (position < stop) begin
        moved = 0;
        foreach (regions[r]) begin
          if (need_write && !regions[r].writable) continue;
          if (position >= regions[r].base && position < regions[r].base + regions[r].size) begin
            position = regions[r].base + regions[r].size;
            moved    = 1;
          end
        end
        if (!moved) return 0;
      end
      return 1;
    endfunction

    function bit touches_writable(longint unsigned address, longint unsigned length);
      foreach (regions[r]) begin
        if (regions[r].writable && address < regions[r].base + regions[r].size &&
            regions[r].base < address + length)
          return 1;
      end
      return 0;
    endfunction

    function void load_hex(string path);
      int                 fd;
      int                 count;
      logic        [63:0] address;
      beat_t              data;
      string              line;
      int unsigned        number = 0;
      int unsigned        loaded = 0;
      fd = $fopen(path, "r");
      if (fd == 0) fail($sformatf("cannot open %s", path));
      forever begin
        if ($feof(fd)) break;
        line = "";
        if ($fgets(line, fd) == 0) break;
        number++;
        line = trim(line);
        if (line == "" || line[0] == "#") continue;
        count = $sscanf(line, "%h %h", address, data);
        if (count != 2) fail($sformatf("memory.hex line %0d: expected 'ADDR DATA'", number));
        if (lane_of(address) != 0)
          fail($sformatf("memory.hex line %0d: address %h not beat aligned", number, address));
        beats[address>>BEAT_SHIFT] = data;
        loaded++;
      end
      $fclose(fd);
      note($sformatf("memory.hex: %0d beats loaded", loaded));
    endfunction
  endclass

  gsic_setup setup;
  gsic_expect expected;
  gsic_memory memory;

  function automatic logic [1:0] window_resp(ref error_window_t windows[$],
                                             input longint unsigned address);
    foreach (windows[w]) begin
      if (address >= windows[w].base && address < windows[w].base + windows[w].size)
        return windows[w].resp;
    end
    return 2'b00;
  endfunction

  // A register write as the block applies it, byte by byte under WSTRB
  function automatic logic [31:0] merge_strobes(logic [31:0] old, logic [31:0] value,
                                                logic [3:0] strobe);
    logic [31:0] merged = old;
    for (int b = 0; b < 4; b++) if (strobe[b]) merged[8*b+:8] = value[8*b+:8];
    return merged;
  endfunction

  // A write on the AXI4-Lite slave of gsic_top, with the cycle count and the
  // irq level that its checker gave when AW and W were both taken
  typedef struct {
    logic [11:0]     offset;
    logic [31:0]     data;
    logic [3:0]      strobe;
    longint unsigned taken;
    bit              irq_high;
  } axil_write_t;

  // Writes on the AXI4-Lite slave from their AW and W handshakes to their B
  // handshake. The checkers call these steps in the order their rules need
  // within one edge, so each one decides how AW, W and B of the same cycle
  // line up against its other events.
  class gsic_axil_writes;
    logic        [11:0] addresses[$];
    logic        [35:0] beats    [$];
    axil_write_t        open     [$];

    function void clear();
      addresses.delete();
      beats.delete();
      open.delete();
    endfunction

    function void take_address(logic [11:0] address);
      addresses.push_back({address[11:2], 2'b00});
    endfunction

    function void take_beat(logic [31:0] data, logic [3:0] strobe);
      beats.push_back({strobe, data});
    endfunction

    // AW and W pair in the order they are taken. One of the two queues is
    // empty after every pairing, so at most one write completes per cycle.
    function bit pair(longint unsigned now = 0, bit irq_high = 0);
      axil_write_t write;
      if (addresses.size() == 0 || beats.size() == 0) return 0;
      write.offset = addresses.pop_front();
      {write.strobe, write.data} = beats.pop_front();
      write.taken = now;
      write.irq_high = irq_high;
      open.push_back(write);
      return 1;
    endfunction

    function axil_write_t newest();
      return open[open.size()-1];
    endfunction

    function bit oldest(output axil_write_t write);
      if (open.size() == 0) return 0;
      write = open[0];
      return 1;
    endfunction

    // At the B handshake
    function bit answer(output axil_write_t write);
      if (open.size() == 0) return 0;
      write = open.pop_front();
      return 1;
    endfunction

    // An AW still waiting for its W counts as well
    function bit pending(logic [11:0] offset);
      foreach (addresses[i]) if (addresses[i] == offset) return 1;
      foreach (open[i]) if (open[i].offset == offset) return 1;
      return 0;
    endfunction
  endclass

endpackage
