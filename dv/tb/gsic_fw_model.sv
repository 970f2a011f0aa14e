// Firmware model: runs fw.txt on the AXI4-Lite port and reads completions
module gsic_fw_model #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    output logic reset_request,
    input  wire  program_start,
    output logic program_done,

    output logic        m_axil_awvalid,
    input  wire         m_axil_awready,
    output logic [11:0] m_axil_awaddr,
    output logic [ 2:0] m_axil_awprot,
    output logic        m_axil_wvalid,
    input  wire         m_axil_wready,
    output logic [31:0] m_axil_wdata,
    output logic [ 3:0] m_axil_wstrb,
    input  wire         m_axil_bvalid,
    output logic        m_axil_bready,
    input  wire  [ 1:0] m_axil_bresp,
    output logic        m_axil_arvalid,
    input  wire         m_axil_arready,
    output logic [11:0] m_axil_araddr,
    output logic [ 2:0] m_axil_arprot,
    input  wire         m_axil_rvalid,
    output logic        m_axil_rready,
    input  wire  [31:0] m_axil_rdata,
    input  wire  [ 1:0] m_axil_rresp,

    input wire irq,

    // completions as read, and the ring as firmware sees it
    output logic         cpl_valid,
    output logic [  7:0] cpl_slot,
    output logic [127:0] cpl_entry,
    output logic [ 63:0] ring_base,
    output logic [  8:0] ring_size,
    output logic [  7:0] ring_tail,
    output logic         ring_reset_pending,
    output logic         ring_restart
);
  import gsic_tb_pkg::*;
  `include "gsic_defs.vh"

  localparam int MAX_DELAY = 4;
  localparam int POLL_GAP = 16;
  // A queue reset stops the issue of reads two cycles after its CTRL write
  // is taken (interface specification, section Queue reset)
  localparam longint unsigned QRESET_REACH = 2;

  gsic_random random;
  string lines[$];
  bit phase;
  logic [31:0] ctrl_shadow;
  logic [31:0] irq_enable_shadow;
  bit immediate;
  bit immediate_read;
  bit prompt;
  logic [31:0] kept[logic [11:0]];
  gsic_random held_random;
  bit held_open;
  logic [11:0] held_offset;
  longint unsigned held_release;

  function automatic void reset_shadows();
    ring_base          = '0;
    ring_size          = 9'd256;
    ring_tail          = '0;
    phase              = 1'b1;
    ctrl_shadow        = '0;
    irq_enable_shadow  = '0;
    ring_reset_pending = 0;
  endfunction

  // Register write with independent random delays on AWVALID, WVALID and
  // BREADY. BREADY waits count only once address and data are taken, so a
  // response can be held off. An immediate write raises both valids in the
  // first cycle. A write with a hold returns once its address and data are
  // taken and leaves its B response held for that many cycles, so that the
  // next write is presented behind it, as AXI4-Lite allows. Only one write
  // is held at a time.
  task automatic register_write(input logic [11:0] offset, input logic [31:0] value,
                                input logic [3:0] strobe = 4'hF, input int unsigned hold = 0);
    int unsigned address_wait = immediate ? 0 : random.below(MAX_DELAY);
    int unsigned data_wait = immediate ? 0 : random.below(MAX_DELAY);
    int unsigned response_wait = prompt ? 0 : random.below(MAX_DELAY);
    bit address_done = 0;
    bit data_done = 0;
    bit response_done = 0;
    bit taken = 0;
    logic [11:0] register_offset = {offset[11:2], 2'b00};
    if (held_open) hold = 0;
    immediate = 0;
    prompt = 0;
    m_axil_awaddr <= offset;
    m_axil_wdata  <= value;
    m_axil_wstrb  <= strobe;
    while (!response_done) begin
      m_axil_awvalid <= !address_done && address_wait == 0;
      m_axil_wvalid <= !data_done && data_wait == 0;
      m_axil_bready  <= held_open ? cycle >= held_release :
          address_done && data_done && hold == 0 && response_wait == 0;
      @(posedge clk);
      if (m_axil_awvalid && m_axil_awready) address_done = 1;
      if (m_axil_wvalid && m_axil_wready) data_done = 1;
      if (address_done && data_done && !taken) begin
        taken = 1;
        if (register_offset == REG_CTRL && strobe[0] && value[CTRL_QRESET_BIT]) begin
          qreset_stop_pending = 1;
          qreset_stop_cycle   = cycle + QRESET_REACH;
        end
      end
      if (m_axil_bvalid && m_axil_bready) begin
        if (held_open) begin
          held_response();
        end else begin
          if (!address_done || !data_done)
            fail($sformatf(
                 "register write %03h: response before the address and data were taken", offset));
          if (m_axil_bresp != RESP_OKAY)
            fail($sformatf("register write %03h: BRESP %0d", offset, m_axil_bresp));
          response_done = 1;
        end
      end
      if (taken && hold != 0 && !held_open) begin
        held_open = 1;
        held_offset = register_offset;
        held_release = cycle + 64'(hold);
        note($sformatf(
             "register write %03h taken, its B response held for %0d cycles", register_offset, hold
             ));
        response_done = 1;
      end
      if (address_wait != 0) address_wait--;
      if (data_wait != 0) data_wait--;
      if (address_done && data_done && response_wait != 0) response_wait--;
    end
    m_axil_awvalid <= 1'b0;
    m_axil_wvalid  <= 1'b0;
    m_axil_bready  <= 1'b0;
    track_write(register_offset, merge_strobes(shadow_value(register_offset), value, strobe));
  endtask

  // The B response of the held write, taken in order ahead of any later one
  task automatic held_response();
    if (m_axil_bresp != RESP_OKAY)
      fail($sformatf("register write %03h: BRESP %0d", held_offset, m_axil_bresp));
    held_open = 0;
    note($sformatf("held B response of register write %03h taken", held_offset));
  endtask

  // Every command other than a write waits for the held response first,
  // so that reads and waits see the writes before them in effect
  task automatic release_held();
    while (held_open) begin
      m_axil_bready <= cycle >= held_release;
      @(posedge clk);
      if (m_axil_bvalid && m_axil_bready) held_response();
    end
    m_axil_bready <= 1'b0;
  endtask

  // A hold drawn for a plain write of the program when setup.txt asks for them
  function automatic int unsigned drawn_hold();
    if (setup.held_b_percent == 0 || !held_random.chance(setup.held_b_percent)) return 0;
    return setup.held_b_least + held_random.below(setup.held_b_most - setup.held_b_least + 1);
  endfunction

  task automatic register_read(input logic [11:0] offset, output logic [31:0] value);
    int unsigned address_wait = (immediate || immediate_read) ? 0 : random.below(MAX_DELAY);
    int unsigned data_wait = random.below(MAX_DELAY);
    bit address_done = 0;
    bit data_done = 0;
    if (immediate_read) immediate_read = 0;
    else immediate = 0;
    m_axil_araddr <= offset;
    while (!data_done) begin
      m_axil_arvalid <= !address_done && address_wait == 0;
      m_axil_rready  <= address_done && data_wait == 0;
      @(posedge clk);
      if (m_axil_arvalid && m_axil_arready) address_done = 1;
      if (m_axil_rvalid && m_axil_rready) begin
        if (!address_done)
          fail($sformatf("register read %03h: data before the address was taken", offset));
        if (m_axil_rresp != RESP_OKAY)
          fail($sformatf("register read %03h: RRESP %0d", offset, m_axil_rresp));
        value     = m_axil_rdata;
        data_done = 1;
      end
      if (address_wait != 0) address_wait--;
      if (address_done && data_wait != 0) data_wait--;
    end
    m_axil_arvalid <= 1'b0;
    m_axil_rready  <= 1'b0;
  endtask

  // A partial write keeps the unstrobed bytes of firmware's own copy
  function automatic logic [31:0] shadow_value(logic [11:0] offset);
    case (offset)
      REG_CTRL:        return ctrl_shadow;
      REG_IRQ_ENABLE:  return irq_enable_shadow;
      REG_CPL_BASE_LO: return ring_base[31:0];
      REG_CPL_BASE_HI: return ring_base[63:32];
      REG_CPL_SIZE:    return {23'd0, ring_size};
      REG_CPL_TAIL:    return {24'd0, ring_tail};
      default:         return '0;
    endcase
  endfunction

  // Registers whose value firmware keeps for itself
  function automatic void track_write(logic [11:0] offset, logic [31:0] value);
    case (offset)
      REG_CTRL: begin
        ctrl_shadow = value & (32'd1 << CTRL_ENABLE_BIT);
        if (value[CTRL_QRESET_BIT]) ring_reset_pending = 1;
      end
      REG_IRQ_ENABLE:  irq_enable_shadow = value;
      REG_CPL_BASE_LO: ring_base[31:0] = value & 32'hFFFF_FFF0;
      REG_CPL_BASE_HI: ring_base[63:32] = value & 32'((64'd1 << (AXI_ADDR_W - 32)) - 1);
      REG_CPL_SIZE:    if (value >= 2 && value <= RING_MAX) ring_size = value[8:0];
      REG_CPL_TAIL:    if (!ring_reset_pending) ring_tail = value[7:0];
      default:         ;
    endcase
  endfunction

  // After a queue reset the block writes slot 0 with phase 1 again.
  task automatic restart_ring();
    ring_reset_pending = 0;
    ring_tail          = '0;
    phase              = 1'b1;
    ring_restart <= 1'b1;
    @(posedge clk);
    ring_restart <= 1'b0;
  endtask

  // IDLE means no AXI transaction is outstanding, so a response the memory
  // still holds back must not be pending when IDLE reads 1.
  task automatic wait_idle();
    logic [31:0] status;
    forever begin
      register_read(REG_STATUS, status);
      if (status[STATUS_IDLE_BIT]) break;
      repeat (POLL_GAP) @(posedge clk);
    end
    if (held_writes_open != 0)
      fail($sformatf(
           "STATUS.IDLE reads 1 while %0d held write response(s) are still outstanding",
           held_writes_open
           ));
  endtask

  function automatic bit in_ring(longint unsigned address);
    return address >= ring_base && address < ring_base + longint'(ring_size) * CPL_BYTES;
  endfunction

  function automatic bit held_back(longint unsigned address);
    longint unsigned beat = beat_of(address);
    foreach (setup.wr_slow[w]) begin
      if (beat >= setup.wr_slow[w].base && beat < setup.wr_slow[w].base + setup.wr_slow[w].size)
        return 1;
    end
    return 0;
  endfunction

  // Queue reset while a completion write is outstanding. The case holds
  // that write's B response back with a wr_slow window, and the reset must
  // be written before the response arrives, or the case proves nothing.
  task automatic qreset_at_completion();
    longint unsigned address;
    bit              found = 0;
    int unsigned     answered;
    watch_write_address = 1;
    write_addresses.delete();
    while (!found) begin
      @(posedge clk);
      while (write_addresses.size() != 0 && !found) begin
        address = write_addresses.pop_front();
        found   = in_ring(address);
      end
    end
    watch_write_address = 0;
    if (!held_back(address))
      fail($sformatf(
           "completion write to %h lies in no wr_slow window, so its response is not held", address
           ));
    note($sformatf("completion write to %h issued, writing CTRL.QRESET", address));
    answered = held_writes_answered;
    register_write(REG_CTRL, ctrl_shadow | (32'd1 << CTRL_QRESET_BIT));
    if (held_writes_answered != answered)
      fail($sformatf(
           "the completion write to %h was answered before CTRL.QRESET was taken: lengthen its wr_slow window",
           address
           ));
  endtask

  task automatic queue_reset();
    logic [31:0] value;
    register_write(REG_CTRL, ctrl_shadow | (32'd1 << CTRL_QRESET_BIT));
    wait_idle();
    register_read(REG_CTRL, value);
    if (value[CTRL_QRESET_BIT]) fail("CTRL.QRESET still reads 1 with STATUS.IDLE set");
    restart_ring();
  endtask

  // Queue reset written with no delay on AW and W in the cycle after a
  // checker event next happens
  task automatic qreset_at_event(input string name);
    int unsigned seen = cover_hits.exists(name) ? cover_hits[name] : 0;
    while (!cover_hits.exists(name) || cover_hits[name] == seen) @(posedge clk);
    note($sformatf("checker event %s, writing CTRL.QRESET", name));
    immediate = 1;
    queue_reset();
  endtask

  task automatic wait_event(input string name);
    int unsigned seen = cover_hits.exists(name) ? cover_hits[name] : 0;
    while (!cover_hits.exists(name) || cover_hits[name] == seen) @(posedge clk);
    note($sformatf("checker event %s", name));
  endtask

  task automatic check_entry();
    longint unsigned address = ring_base + longint'(ring_tail) * CPL_BYTES;
    entry_t          entry;
    for (int b = 0; b < CPL_BYTES; b++) entry[8*b+:8] = memory.read_byte(address + 64'(b));
    if (entry[CPL_PHASE_LSB] != phase)
      fail($sformatf(
           "completion slot %0d at %h: phase %0d, expected %0d (entry %h)",
           ring_tail,
           address,
           entry[CPL_PHASE_LSB],
           phase,
           entry
           ));
    cpl_slot  <= ring_tail;
    cpl_entry <= entry;
    cpl_valid <= 1'b1;
    @(posedge clk);
    cpl_valid <= 1'b0;
  endtask

  task automatic wait_completions(int unsigned count);
    logic [31:0] head;
    int unsigned available;
    if (setup.irq_mode && !irq_enable_shadow[IRQ_CPL_BIT])
      register_write(REG_IRQ_ENABLE, irq_enable_shadow | (32'd1 << IRQ_CPL_BIT));
    forever begin
      register_read(REG_CPL_HEAD, head);
      if (head[31:8] != '0) fail($sformatf("CPL_HEAD read %08h: bits 31:8 are not 0", head));
      available = (int'(head[7:0]) + int'(ring_size) - int'(ring_tail)) % int'(ring_size);
      if (available >= count) break;
      if (setup.irq_mode) begin
        while (!irq) @(posedge clk);
        register_write(REG_IRQ_STATUS, 32'd1 << IRQ_CPL_BIT);
      end else begin
        repeat (POLL_GAP + random.below(POLL_GAP)) @(posedge clk);
      end
    end
    repeat (count) begin
      check_entry();
      ring_tail = 8'((int'(ring_tail) + 1) % int'(ring_size));
      if (ring_tail == 0) phase = !phase;
      register_write(REG_CPL_TAIL, {24'd0, ring_tail});
    end
  endtask

  // A write and a read raised together the moment irq rises, so that they
  // reach the block in the first cycles after the event that raised it
  task automatic access_at_irq(input logic [11:0] write_offset, input logic [31:0] write_value,
                               input logic [11:0] read_offset, output logic [31:0] read_value);
    if (irq) fail("access_at_irq: irq is already high");
    wait (irq);
    note("irq rose, write and read raised at once");
    immediate = 1;
    immediate_read = 1;
    fork
      register_write(write_offset, write_value);
      register_read(read_offset, read_value);
    join
  endtask

  // Back-to-back writes of one value for a number of cycles
  task automatic write_stream(input logic [11:0] offset, input logic [31:0] value,
                              input longint unsigned cycles);
    longint unsigned stop = cycle + cycles;
    int unsigned     count = 0;
    while (cycle < stop) begin
      immediate = 1;
      register_write(offset, value);
      count++;
    end
    note($sformatf("%0d writes of %08h to %03h", count, value, offset));
  endtask

  // Reads IRQ_STATUS for a number of cycles and clears the bits under the
  // mask that it finds set. The clear waits POLL_GAP cycles, so that the
  // event behind the bit is well past and the checkers can hold irq to its
  // fall bound.
  task automatic irq_poll_clear(input logic [31:0] mask, input longint unsigned cycles);
    longint unsigned stop = cycle + cycles;
    logic [31:0] status;
    int unsigned found = 0;
    while (cycle < stop) begin
      register_read(REG_IRQ_STATUS, status);
      if ((status & mask) != 0) begin
        repeat (POLL_GAP) @(posedge clk);
        register_write(REG_IRQ_STATUS, status & mask);
        found++;
      end
    end
    note($sformatf("IRQ_STATUS showed a bit under %08h %0d times", mask, found));
  endtask

  // Back-to-back reads of one register, until it shows VALUE under MASK
  // (poll) or, with no value checked, for a number of cycles (read_stream)
  task automatic read_back_to_back(input logic [11:0] offset, input bit until_value,
                                   input logic [31:0] value, input logic [31:0] mask,
                                   input longint unsigned cycles);
    longint unsigned        stop = cycle + cycles;
    logic            [31:0] data;
    int unsigned            count = 0;
    forever begin
      immediate_read = 1;
      register_read(offset, data);
      count++;
      if (until_value ? (data & mask) == value : cycle >= stop) break;
    end
    note($sformatf("%0d reads of %03h, the last %08h", count, offset, data));
  endtask

  task automatic run_line(string line);
    string command;
    longint unsigned first;
    longint unsigned second;
    longint unsigned third;
    logic [511:0] descriptor;
    logic [31:0] value;
    longint unsigned fourth;
    longint unsigned fifth;
    string name;
    int count;
    command = first_word(line);
    if (!(command == "write" || command == "write_strb" || command == "doorbell" ||
          command == "write_held" || command == "write_at_once" || command == "write_desc"))
      release_held();
    case (command)
      "write": begin
        count = $sscanf(line, "%s %h %h", command, first, second);
        if (count != 3) fail("fw.txt: expected 'write OFF VALUE'");
        register_write(first[11:0], second[31:0], 4'hF, drawn_hold());
      end
      "write_at_once": begin
        count = $sscanf(line, "%s %h %h", command, first, second);
        if (count != 3) fail("fw.txt: expected 'write_at_once OFF VALUE'");
        immediate = 1;
        prompt = 1;
        register_write(first[11:0], second[31:0]);
      end
      "write_held": begin
        count = $sscanf(line, "%s %h %h %d %d", command, first, second, third, fourth);
        if (count != 5 || third == 0 || third > fourth)
          fail("fw.txt: expected 'write_held OFF VALUE LEAST MOST' with 1 <= LEAST <= MOST");
        if (held_open) fail("fw.txt: write_held while an earlier write's B response is still held");
        register_write(first[11:0], second[31:0], 4'hF, int'(third) + held_random.below(
                       int'(fourth - third) + 1));
      end
      "read": begin
        count = $sscanf(line, "%s %h %h %h", command, first, second, third);
        if (count != 4 || second >> 32 != 0 || third >> 32 != 0)
          fail("fw.txt: expected 'read OFF VALUE MASK' with 32-bit VALUE and MASK");
        register_read(first[11:0], value);
        if ((value & third[31:0]) != second[31:0])
          fail($sformatf(
               "register %03h read %08h, expected %08h under mask %08h",
               first[11:0],
               value,
               second[31:0],
               third[31:0]
               ));
      end
      "doorbell": begin
        count = $sscanf(line, "%s %h", command, first);
        if (count != 2) fail("fw.txt: expected 'doorbell TAIL'");
        register_write(REG_DESC_TAIL, first[31:0], 4'hF, drawn_hold());
        doorbell_cycle = cycle;
      end
      "wait_cpl": begin
        count = $sscanf(line, "%s %d", command, first);
        if (count != 2) fail("fw.txt: expected 'wait_cpl N'");
        wait_completions(int'(first));
      end
      "wait_idle": begin
        wait_idle();
        if (ring_reset_pending) restart_ring();
      end
      "wait_write_beats": begin
        count = $sscanf(line, "%s %d", command, first);
        if (count != 2 || first == 0)
          fail("fw.txt: expected 'wait_write_beats N' with N of 1 or more");
        second = write_beats_taken;
        while (write_beats_taken - second < first) @(posedge clk);
        note($sformatf("%0d write beats taken", write_beats_taken - second));
      end
      "qreset_at_cpl": qreset_at_completion();
      "write_strb": begin
        count = $sscanf(line, "%s %h %h %h", command, first, second, third);
        if (count != 4) fail("fw.txt: expected 'write_strb OFF VALUE STRB'");
        register_write(first[11:0], second[31:0], third[3:0], drawn_hold());
      end
      "read_keep", "read_same": begin
        count = $sscanf(line, "%s %h", command, first);
        if (count != 2) fail($sformatf("fw.txt: expected '%s OFF'", command));
        register_read(first[11:0], value);
        if (command == "read_keep") kept[first[11:0]] = value;
        else if (!kept.exists(first[11:0]))
          fail($sformatf("fw.txt: read_same %03h with no read_keep before it", first[11:0]));
        else if (value != kept[first[11:0]])
          fail($sformatf(
               "register %03h read %08h, expected %08h as kept earlier",
               first[11:0],
               value,
               kept[first[11:0]]
               ));
      end
      "access_at_irq": begin
        count = $sscanf(line, "%s %h %h %h %h %h", command, first, second, third, fourth, fifth);
        if (count != 6 || fourth >> 32 != 0 || fifth >> 32 != 0)
          fail(
              "fw.txt: expected 'access_at_irq WOFF WVALUE ROFF RVALUE RMASK' with 32-bit RVALUE and RMASK");
        access_at_irq(first[11:0], second[31:0], third[11:0], value);
        if (ring_reset_pending) restart_ring();
        if ((value & fifth[31:0]) != fourth[31:0])
          fail($sformatf(
               "register %03h read %08h at irq, expected %08h under mask %08h",
               third[11:0],
               value,
               fourth[31:0],
               fifth[31:0]
               ));
      end
      "write_stream": begin
        count = $sscanf(line, "%s %h %h %d", command, first, second, third);
        if (count != 4) fail("fw.txt: expected 'write_stream OFF VALUE CYCLES'");
        write_stream(first[11:0], second[31:0], third);
      end
      "irq_poll_clear": begin
        count = $sscanf(line, "%s %h %d", command, first, second);
        if (count != 3) fail("fw.txt: expected 'irq_poll_clear MASK CYCLES'");
        irq_poll_clear(first[31:0], second);
      end
      "poll": begin
        count = $sscanf(line, "%s %h %h %h", command, first, second, third);
        if (count != 4 || second >> 32 != 0 || third >> 32 != 0)
          fail("fw.txt: expected 'poll OFF VALUE MASK' with 32-bit VALUE and MASK");
        read_back_to_back(first[11:0], 1, second[31:0], third[31:0], 0);
      end
      "read_stream": begin
        count = $sscanf(line, "%s %h %d", command, first, second);
        if (count != 3) fail("fw.txt: expected 'read_stream OFF CYCLES'");
        read_back_to_back(first[11:0], 0, '0, '0, second);
      end
      "covered": begin
        count = $sscanf(line, "%s %s", command, name);
        if (count != 2) fail("fw.txt: expected 'covered NAME'");
        if (!cover_hits.exists(name)) fail($sformatf("checker event %s never happened", name));
        note($sformatf("checker event %s happened %0d times", name, cover_hits[name]));
      end
      "prot": begin
        count = $sscanf(line, "%s %h", command, first);
        if (count != 2 || first > 7) fail("fw.txt: expected 'prot P' with P of 0 to 7");
        m_axil_awprot <= first[2:0];
        m_axil_arprot <= first[2:0];
      end
      "delay": begin
        count = $sscanf(line, "%s %d", command, first);
        if (count != 2) fail("fw.txt: expected 'delay N'");
        repeat (int'(first)) @(posedge clk);
      end
      "reset": begin
        count = $sscanf(line, "%s %d", command, first);
        if (count != 2 || first == 0) fail("fw.txt: expected 'reset N' with N of 1 or more");
        reset_request <= 1'b1;
        repeat (int'(first)) @(posedge clk);
        reset_request <= 1'b0;
        reset_shadows();
        immediate = 1;
      end
      "reads_open_at_reset": begin
        count = $sscanf(line, "%s %h %h %d", command, first, second, third);
        if (count != 4) begin
          count = $sscanf(line, "%s %h %h", command, first, second);
          third = 4;
        end
        if (count < 3 || second == 0 || third == 0 || third > 4)
          fail(
              "fw.txt: expected 'reads_open_at_reset BASE SIZE [BEATS]' with SIZE of 1 or more and BEATS of 1 to 4");
        if (reads_open_armed) fail("fw.txt: reads_open_at_reset again before a reset checked it");
        reads_open_armed    = 1;
        reads_open_base     = first;
        reads_open_size     = second;
        reads_open_beats    = int'(third);
        reads_open_issued   = 0;
        reads_open_returned = 0;
      end
      "inverse_at_reset": begin
        if (line != "inverse_at_reset") fail("fw.txt: expected 'inverse_at_reset' alone");
        arm_inverse_at_reset();
      end
      "wait_event": begin
        count = $sscanf(line, "%s %s", command, name);
        if (count != 2) fail("fw.txt: expected 'wait_event NAME'");
        wait_event(name);
      end
      "qreset":        queue_reset();
      "qreset_at": begin
        count = $sscanf(line, "%s %s", command, name);
        if (count != 2) fail("fw.txt: expected 'qreset_at NAME'");
        qreset_at_event(name);
      end
      "zero": begin
        count = $sscanf(line, "%s %h %h", command, first, second);
        if (count != 3) fail("fw.txt: expected 'zero BASE SIZE'");
        for (longint unsigned b = 0; b < second; b++) memory.write_byte(first + b, 8'h00);
      end
      "write_desc": begin
        count = $sscanf(line, "%s %h %h", command, first, descriptor);
        if (count != 3) fail("fw.txt: expected 'write_desc ADDR HEX128'");
        for (int b = 0; b < DESC_BYTES; b++) memory.write_byte(first + 64'(b), descriptor[8*b+:8]);
      end
      default:         fail($sformatf("fw.txt: unknown command '%s'", command));
    endcase
  endtask

  initial begin
    reset_request      = 1'b0;
    program_done       = 1'b0;
    m_axil_awvalid     = 1'b0;
    m_axil_awaddr      = '0;
    m_axil_awprot      = '0;
    m_axil_wvalid      = 1'b0;
    m_axil_wdata       = '0;
    m_axil_wstrb       = '0;
    m_axil_bready      = 1'b0;
    m_axil_arvalid     = 1'b0;
    m_axil_araddr      = '0;
    m_axil_arprot      = '0;
    m_axil_rready      = 1'b0;
    cpl_valid          = 1'b0;
    cpl_slot           = '0;
    cpl_entry          = '0;
    ring_restart       = 1'b0;
    ring_reset_pending = 1'b0;
    immediate          = 0;
    immediate_read     = 0;
    prompt             = 0;
    held_open          = 0;
    held_offset        = '0;
    held_release       = 0;
    reset_shadows();

    wait (program_start);
    random = new(run_seed, 6);
    held_random = new(run_seed, 8);
    read_lines({case_dir, "/fw.txt"}, lines, 0);
    @(posedge clk);
    while (!rst_n) @(posedge clk);
    foreach (lines[i]) begin
      if (lines[i] == "") continue;
      fw_line    = i + 1;
      fw_command = lines[i];
      note($sformatf("fw.txt line %0d: %s", fw_line, lines[i]));
      run_line(lines[i]);
    end
    fw_command = "end of program";
    release_held();
    if (reads_open_armed)
      fail("reads_open_at_reset: no queue reset or rst_n came after it to check the open reads");
    if (inverse_at_reset_armed)
      fail(
          "inverse_at_reset: no queue reset reached gsic_core after it to check the inverse in flight");
    program_done <= 1'b1;
  end

endmodule
