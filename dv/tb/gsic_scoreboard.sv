// Scoreboard: completions against expect.txt, final LLR memory, ring writes
module gsic_scoreboard #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    input wire         cpl_valid,
    input wire [  7:0] cpl_slot,
    input wire [127:0] cpl_entry,
    input wire [ 63:0] ring_base,
    input wire [  8:0] ring_size,
    input wire [  7:0] ring_tail,
    input wire         ring_reset_pending,
    input wire         ring_restart,

    input  wire  final_check,
    output logic final_done
);
  import gsic_tb_pkg::*;
  `include "gsic_defs.vh"

  // Completion fields that are compared; the cycle count is only printed.
  localparam entry_t COMPARE_MASK = {32'd0, {96{1'b1}}};
  localparam longint unsigned ADDRESS_MASK = (64'd1 << AXI_ADDR_W) - 1;

  int unsigned next_cpl = 0;
  int unsigned producer = 0;
  bit restarted = 0;
  bit job_has_beat = 0;
  longint unsigned last_completion_cycle = 0;
  longint unsigned elapsed[int unsigned];
  longint unsigned last_beat = 0;
  strobe_t written[longint unsigned];
  bit expected_beat[longint unsigned];

  function automatic string status_name(logic [3:0] status);
    case (status)
      ST_OK:        return "OK";
      ST_ERR_DESC:  return "ERR_DESC";
      ST_ERR_FETCH: return "ERR_FETCH";
      ST_ERR_RD:    return "ERR_RD";
      ST_ERR_WR:    return "ERR_WR";
      default:      return "unknown";
    endcase
  endfunction

  function automatic string entry_text(entry_t entry);
    string status = status_name(entry[CPL_STATUS_LSB+:CPL_STATUS_W]);
    return $sformatf(
        "tag %0h status %s index %0d phase %0d re %0d fail_prb %0d cycles %0d",
        entry[CPL_TAG_LSB+:TAG_W],
        status,
        entry[CPL_INDEX_LSB+:RING_IDX_W],
        entry[CPL_PHASE_LSB],
        entry[CPL_RE_COUNT_LSB+:RE_W],
        entry[CPL_FAIL_PRB_LSB+:PRB_W],
        entry[CPL_CYCLES_LSB+:CYCLE_W]
    );
  endfunction

  // Completion read by firmware
  function automatic void check_completion(int unsigned slot, entry_t entry);
    expected_cpl_t expected_entry;
    longint unsigned cycles = 64'(entry[CPL_CYCLES_LSB+:CYCLE_W]);
    string text = entry_text(entry);
    note($sformatf("completion slot %0d: %s", slot, text));
    if (elapsed.exists(slot))
      note($sformatf(
           "completion slot %0d: written %0d cycles after the doorbell or the previous completion",
           slot,
           elapsed[slot]
           ));
    if (next_cpl >= expected.cpls.size())
      fail($sformatf(
           "completion in slot %0d beyond the %0d that expect.txt lists: %s",
           slot,
           expected.cpls.size(),
           text
           ));
    expected_entry = expected.cpls[next_cpl];
    if (expected_entry.slot != slot)
      fail($sformatf(
           "completion %0d (expect.txt line %0d) is for slot %0d but firmware read slot %0d",
           next_cpl,
           expected_entry.line,
           expected_entry.slot,
           slot
           ));
    if ((entry & COMPARE_MASK) != (expected_entry.entry & COMPARE_MASK)) begin
      string wanted = entry_text(expected_entry.entry);
      fail($sformatf(
           "completion slot %0d (expect.txt line %0d): got %s, expected %s",
           slot,
           expected_entry.line,
           text,
           wanted
           ));
    end
    if (expected_entry.has_cycles_max && cycles > expected_entry.cycles_max)
      fail($sformatf(
           "completion slot %0d: job took %0d cycles, limit %0d",
           slot,
           cycles,
           expected_entry.cycles_max
           ));
    if (expected_entry.has_cycles_max)
      note($sformatf(
           "completion slot %0d: %0d cycles within the limit of %0d",
           slot,
           cycles,
           expected_entry.cycles_max
           ));
    next_cpl++;
  endfunction

  function automatic strobe_t ring_lanes(longint unsigned beat);
    longint unsigned ring_end = ring_base + longint'(ring_size) * CPL_BYTES;
    strobe_t         lanes = '0;
    if (beat + 64'(BEAT_BYTES) <= ring_base || beat >= ring_end) return lanes;
    for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
      lanes[b] = (beat + 64'(b) >= ring_base && beat + 64'(b) < ring_end);
    end
    return lanes;
  endfunction

  // A new job's writes start after the last completion was issued, and a
  // reset or queue reset abandons the job in flight.
  function automatic void start_job();
    job_has_beat = 0;
  endfunction

  // Completion entries must be whole, in ring order and never on an entry
  // firmware has not read. LLR beats of one job must rise in address, which
  // also means no byte is written twice.
  function automatic void check_issued(write_record_t record);
    strobe_t         lanes = ring_lanes(record.address);
    strobe_t         slot_mask;
    int unsigned     slot;
    int unsigned     unread;
    longint unsigned step;
    int unsigned     size = int'(ring_size);
    int unsigned     tail = int'(ring_tail);
    bit              completion = 0;
    for (int unsigned b = 0; b < BEAT_BYTES; b += CPL_BYTES) begin
      slot_mask = {{(BEAT_BYTES - CPL_BYTES) {1'b0}}, {CPL_BYTES{1'b1}}} << b;
      if ((record.strobe & lanes & slot_mask) == '0) continue;
      completion = 1;
      slot = int'((record.address + 64'(b) - ring_base) / CPL_BYTES);
      if ((record.strobe & slot_mask) != slot_mask)
        fail($sformatf(
             "completion slot %0d at %h written with strobes %h",
             slot,
             record.address + 64'(b),
             record.strobe
             ));
      // While a queue reset drains, firmware cannot tell when it ends, so
      // both the drained entry and slot 0 of the restarted ring are in order.
      if (ring_reset_pending && !restarted && slot == 0 && producer != 0) begin
        restarted = 1;
        producer  = 0;
        unread    = 0;
      end else begin
        unread = (slot + size - tail) % size;
      end
      if (slot != producer)
        fail($sformatf(
             "completion written to slot %0d, next slot in ring order is %0d", slot, producer));
      if (unread > size - 2)
        fail($sformatf(
             "completion written to slot %0d while firmware has read only up to %0d: an unread entry is overwritten",
             slot,
             ring_tail
             ));
      producer = (slot + 1) % size;
      elapsed[slot] = record.cycle - ((doorbell_cycle > last_completion_cycle) ?
          doorbell_cycle : last_completion_cycle);
      last_completion_cycle = record.cycle;
    end
    if (completion) begin
      start_job();
      return;
    end
    if (record.strobe == '0) return;
    step = (record.address - last_beat) & ADDRESS_MASK;
    if (job_has_beat && (step == 0 || step >= (ADDRESS_MASK >> 1)))
      fail($sformatf(
           "LLR beat %h written after beat %h of the same job: out of address order",
           record.address,
           last_beat
           ));
    last_beat    = record.address;
    job_has_beat = 1;
  endfunction

  function automatic void check_landed(write_record_t record);
    if (written.exists(record.address)) written[record.address] |= record.strobe;
    else written[record.address] = record.strobe;
  endfunction

  function automatic string job_text(expected_llr_t line, longint unsigned address);
    longint unsigned offset;
    if (line.job.text == "") return "";
    if (!line.job.located || address < line.job.llr) return $sformatf(" (%s)", line.job.text);
    offset = address - line.job.llr;
    return $sformatf(
        " (%s: RE %0d, byte %0d of the RE)",
        line.job.text,
        offset / line.job.re_bytes,
        offset % line.job.re_bytes
    );
  endfunction

  // Final memory of the rw regions against the llr lines, then any byte
  // the block wrote that no line or completion slot accounts for
  function automatic void check_memory();
    beat_t           actual;
    longint unsigned ring_end = ring_base + longint'(ring_size) * CPL_BYTES;
    longint unsigned address;
    int unsigned     compared = 0;
    int unsigned     counted;
    foreach (expected.llrs[i]) begin
      actual = memory.read_beat(expected.llrs[i].address);
      expected_beat[expected.llrs[i].address] = 1;
      for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
        if (!expected.llrs[i].mask[b]) continue;
        compared++;
        if (actual[8*b+:8] !== expected.llrs[i].data[8*b+:8]) begin
          longint unsigned byte_address = expected.llrs[i].address + 64'(b);
          string job = job_text(expected.llrs[i], byte_address);
          fail($sformatf(
               "llr beat %h byte %0d (address %h, expect.txt line %0d): expected %02h, got %02h%s",
               expected.llrs[i].address,
               b,
               byte_address,
               expected.llrs[i].line,
               expected.llrs[i].data[8*b+:8],
               actual[8*b+:8],
               job
               ));
        end
      end
    end
    foreach (written[beat]) begin
      if (expected_beat.exists(beat)) continue;
      for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
        address = beat + 64'(b);
        if (!written[beat][b] || (address >= ring_base && address < ring_end)) continue;
        fail($sformatf("block wrote byte %h, which no llr line or completion slot covers", address
             ));
      end
    end
    if (next_cpl != expected.cpls.size())
      fail($sformatf(
           "%0d of %0d expected completions were read, next is slot %0d (expect.txt line %0d)",
           next_cpl,
           expected.cpls.size(),
           expected.cpls[next_cpl].slot,
           expected.cpls[next_cpl].line
           ));
    counted = memory.check_read_counts();
    note($sformatf(
         "scoreboard: %0d completions and %0d LLR bytes in %0d beats match, %0d prior beats read as often as expected",
         next_cpl,
         compared,
         expected.llrs.size(),
         counted
         ));
  endfunction

  // rst_n, or firmware restarting the ring after a queue reset
  function automatic void follow_ring_reset();
    if (!rst_n || (ring_restart && !restarted)) producer = 0;
    if (!rst_n || ring_restart) restarted = 0;
    if (!rst_n || ring_reset_pending || ring_restart) start_job();
  endfunction

  always @(posedge clk) begin
    while (memory != null && memory.write_log.size() != 0) begin
      automatic write_record_t record = memory.write_log.pop_front();
      if (record.landed) check_landed(record);
      else check_issued(record);
    end
    follow_ring_reset();
    if (cpl_valid) check_completion(int'(cpl_slot), cpl_entry);
    if (!rst_n) final_done <= 1'b0;
    else if (final_check && !final_done) begin
      check_memory();
      final_done <= 1'b1;
    end
  end

endmodule
