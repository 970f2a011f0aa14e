// LLR write master: packs the LLR byte stream straight into a four-beat
// buffer of 128-byte beats and writes them out in bursts of 1 or 2 beats,
// aligned to 256 bytes so that no burst crosses 4 KB. The LLR input lands in
// a two-entry skid buffer with a registered ready, so the packers see flops
// and not gsic_llr's FIFO read. An AW is issued only when all of its beats
// are complete in the buffer, so W never waits on upstream data. Completion
// entries share the same AW/W/B channels as 1-beat bursts with 16 strobes.
module gsic_wr #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [           3:0] m_axi_awid,
    output wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,
    output wire [        1023:0] m_axi_wdata,
    output wire [         127:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,
    // Every burst uses ID 0, so responses come back in order
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           3:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           1:0] m_axi_bresp,

    input  wire flush,
    output wire wr_idle,

    input wire                  job_start,
    // The LLR region is 128-byte aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [AXI_ADDR_W-1:0] cfg_llr_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire        llr_valid,
    output wire        llr_ready,
    input  wire [63:0] llr_data,
    input  wire [ 3:0] llr_bytes,
    input  wire        llr_end,
    output wire        wr_done,
    output wire        wr_err,

    input  wire                  cpl_req_valid,
    output wire                  cpl_req_ready,
    // Completion slots are 16-byte aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [AXI_ADDR_W-1:0] cpl_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         127:0] cpl_req_data,
    output wire                  cpl_rsp_valid,
    output wire                  cpl_rsp_err,
    output wire [           1:0] cpl_rsp_resp
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_ADDR_W = AXI_ADDR_W - AXI_BEAT_SHIFT;
  localparam FILL_W = AXI_BEAT_SHIFT;
  localparam BUFFER_BEATS = 4;
  localparam BUFFER_SLOT_W = 2;
  localparam BUFFER_HELD_W = 3;
  localparam BURST_SHIFT = 1;
  localparam BURST_LEN_W = BURST_SHIFT;
  localparam BURST_ENTRY_W = 1 + BURST_LEN_W;
  localparam OUTSTANDING_W = 4;
  localparam PEND_W = 3;
  localparam CPL_SLOT_W = AXI_BEAT_SHIFT - 4;
  localparam CPL_SLOTS = AXI_BEAT_BYTES / CPL_BYTES;
  localparam LLR_DATA_W = LLR_MAX_BYTES * LLR_W;
  localparam LLR_BYTES_W = 4;
  // Below this fill no transfer can complete the beat
  localparam [FILL_W-1:0] FILL_ROOM_LIMIT = AXI_BEAT_BYTES[FILL_W-1:0] - LLR_MAX_BYTES[FILL_W-1:0];

  // Input skid buffer: the head feeds the packers, the skid entry catches the
  // transfer taken while the packers stall
  reg llr_ready_reg;
  reg llr_ready_next;
  reg head_valid_reg;
  reg head_valid_next;
  reg skid_valid_reg;
  reg skid_valid_next;
  reg [LLR_DATA_W-1:0] head_data_reg;
  reg [LLR_BYTES_W-1:0] head_bytes_reg;
  reg [LLR_DATA_W-1:0] skid_data_reg;
  reg [LLR_BYTES_W-1:0] skid_bytes_reg;

  // Beat buffer. The packers write each byte into its lane of the beat being
  // filled, or of the next slot when the transfer completes the beat.
  reg [AXI_DATA_W-1:0] buffer_store[0:BUFFER_BEATS-1];
  reg [FILL_W-1:0] buffer_fill[0:BUFFER_BEATS-1];
  reg [BUFFER_SLOT_W-1:0] fill_slot_reg;
  reg [BUFFER_SLOT_W-1:0] send_slot_reg;
  reg [BUFFER_HELD_W-1:0] held_reg;
  reg [BUFFER_HELD_W-1:0] held_next;

  // Byte packing
  reg [FILL_W-1:0] fill_reg;
  reg [FILL_W-1:0] fill_next;
  reg ending_reg;
  reg ending_next;
  reg ended_reg;
  reg ended_next;

  // Burst formation
  reg [BEAT_ADDR_W-1:0] beat_addr_reg;
  reg [BEAT_ADDR_W-1:0] beat_addr_next;
  reg [PEND_W-1:0] pend_reg;
  reg [PEND_W-1:0] pend_next;
  reg [OUTSTANDING_W-1:0] llr_out_reg;
  reg [OUTSTANDING_W-1:0] llr_out_next;

  // AW register
  reg awvalid_reg;
  reg awvalid_next;
  reg [AXI_ADDR_W-1:0] awaddr_reg;
  reg [AXI_ADDR_W-1:0] awaddr_next;
  reg [BURST_LEN_W-1:0] awlen_reg;
  reg [BURST_LEN_W-1:0] awlen_next;

  // W sequencing
  reg [BURST_LEN_W-1:0] wbeat_reg;
  reg [BURST_LEN_W-1:0] wbeat_next;

  // Completion entry
  reg cpl_busy_reg;
  reg cpl_busy_next;
  reg [CPL_W-1:0] cpl_data_reg;
  reg [CPL_SLOT_W-1:0] cpl_slot_reg;
  reg cpl_rsp_valid_reg;
  reg cpl_rsp_valid_next;
  reg cpl_rsp_err_reg;
  reg cpl_rsp_err_next;
  reg [1:0] cpl_rsp_resp_reg;
  reg [1:0] cpl_rsp_resp_next;

  // Job status
  reg wr_err_reg;
  reg wr_err_next;
  reg wr_done_reg;
  reg wr_done_next;

  // Queue ports. The W queue never holds more than the B queue, and the
  // counts are only watched by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire wq_in_valid;
  wire wq_in_ready;
  wire [BURST_ENTRY_W-1:0] wq_in_data;
  wire wq_out_valid;
  wire wq_out_ready;
  wire [BURST_ENTRY_W-1:0] wq_out_data;
  wire [OUTSTANDING_W-1:0] wq_count;

  wire bq_in_valid;
  wire bq_in_ready;
  wire bq_in_data;
  wire bq_out_valid;
  wire bq_out_ready;
  wire bq_out_data;
  wire [OUTSTANDING_W-1:0] bq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Handshakes
  wire llr_take = llr_valid && llr_ready;
  wire fill_slot_free = (held_reg < BUFFER_BEATS[BUFFER_HELD_W-1:0]);
  wire next_slot_free = (held_reg < BUFFER_BEATS[BUFFER_HELD_W-1:0] - 1'b1);
  wire pack_room = next_slot_free || (fill_slot_free && (fill_reg < FILL_ROOM_LIMIT));
  wire pack_take = head_valid_reg && pack_room && !flush;
  wire cpl_take = cpl_req_valid && cpl_req_ready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire aw_free = !awvalid_reg || m_axi_awready;

  // Skid buffer. The skid entry is only filled while the head waits, and
  // ready drops while it is full, so the port never sees the packers.
  always @* begin
    head_valid_next = head_valid_reg;
    skid_valid_next = skid_valid_reg;
    if (pack_take) begin
      head_valid_next = skid_valid_reg || llr_take;
      skid_valid_next = 1'b0;
    end else if (llr_take) begin
      head_valid_next = 1'b1;
      skid_valid_next = head_valid_reg;
    end
    if (flush) begin
      head_valid_next = 1'b0;
      skid_valid_next = 1'b0;
    end
    llr_ready_next = !skid_valid_next && !ending_next && !ended_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      llr_ready_reg  <= 1'b1;
      head_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      llr_ready_reg  <= llr_ready_next;
      head_valid_reg <= head_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  always @(posedge clk) begin
    if (pack_take && skid_valid_reg) begin
      head_data_reg  <= skid_data_reg;
      head_bytes_reg <= skid_bytes_reg;
    end else if (llr_take && (pack_take || !head_valid_reg)) begin
      head_data_reg  <= llr_data;
      head_bytes_reg <= llr_bytes;
    end
    if (llr_take && head_valid_reg && !pack_take) begin
      skid_data_reg  <= llr_data;
      skid_bytes_reg <= llr_bytes;
    end
  end

  assign llr_ready = rst_n && !flush && llr_ready_reg;

  // Head bytes land at lanes fill .. fill+bytes-1, modulo one beat
  wire [FILL_W:0] fill_sum = {1'b0, fill_reg} + {{(FILL_W - 3) {1'b0}}, head_bytes_reg};
  wire beat_complete = pack_take && fill_sum[FILL_W];
  wire [BUFFER_SLOT_W-1:0] spill_slot = fill_slot_reg + 1'b1;
  // Head bytes, first byte at index 0
  wire [LLR_W-1:0] llr_byte[0:LLR_MAX_BYTES-1];
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < LLR_MAX_BYTES; byte_index = byte_index + 1) begin : g_llr_byte
      assign llr_byte[byte_index] = head_data_reg[byte_index*LLR_W+:LLR_W];
    end
  endgenerate

  // Lanes at or above fill belong to the beat being filled, lanes below it
  // to the next slot
  integer                      lane;
  reg     [        FILL_W-1:0] lane_offset;
  reg     [    AXI_DATA_W-1:0] lane_data;
  reg     [AXI_BEAT_BYTES-1:0] fill_lane_write;
  reg     [AXI_BEAT_BYTES-1:0] spill_lane_write;
  always @* begin
    for (lane = 0; lane < AXI_BEAT_BYTES; lane = lane + 1) begin
      lane_offset = lane[FILL_W-1:0] - fill_reg;
      lane_data[lane*LLR_W+:LLR_W] = llr_byte[lane_offset[2:0]];
      fill_lane_write[lane] = pack_take && (lane_offset[FILL_W-1:3] == {(FILL_W - 3) {1'b0}}) &&
          ({1'b0, lane_offset[2:0]} < head_bytes_reg) && (lane[FILL_W-1:0] >= fill_reg);
      spill_lane_write[lane] = pack_take && (lane_offset[FILL_W-1:3] == {(FILL_W - 3) {1'b0}}) &&
          ({1'b0, lane_offset[2:0]} < head_bytes_reg) && (lane[FILL_W-1:0] < fill_reg);
    end
  end

  integer write_lane;
  always @(posedge clk) begin
    for (write_lane = 0; write_lane < AXI_BEAT_BYTES; write_lane = write_lane + 1) begin
      if (fill_lane_write[write_lane]) begin
        buffer_store[fill_slot_reg][write_lane*LLR_W+:LLR_W] <= lane_data[write_lane*LLR_W+:LLR_W];
      end
      if (spill_lane_write[write_lane]) begin
        buffer_store[spill_slot][write_lane*LLR_W+:LLR_W] <= lane_data[write_lane*LLR_W+:LLR_W];
      end
    end
  end

  // Beat push: a completed beat, or the partial last beat once llr_end has
  // come and the skid buffer is empty. Either way the beat stays in its slot.
  wire stage_empty = !head_valid_reg;
  wire flush_partial = ending_reg && stage_empty && (fill_reg != {FILL_W{1'b0}}) && !flush;
  wire buffer_push = beat_complete || (flush_partial && fill_slot_free);

  // The buffer keeps beats owed to accepted AWs through a flush and drops
  // the rest once W has drained them.
  wire buffer_flush = flush && !wq_out_valid;
  wire beat_out_valid = (held_reg != {BUFFER_HELD_W{1'b0}});
  wire [AXI_DATA_W-1:0] beat_out_data = buffer_store[send_slot_reg];
  wire [FILL_W-1:0] beat_out_fill = buffer_fill[send_slot_reg];
  wire beat_out_ready;

  // Burst decision
  wire [PEND_W-1:0] to_boundary = {{(PEND_W - BURST_SHIFT) {1'b0}}, ~beat_addr_reg[BURST_SHIFT-1:0]} + 1'b1;
  wire pend_reach = (pend_reg >= to_boundary);
  wire llr_burst_ready = !flush && (pend_reg != {PEND_W{1'b0}}) && (pend_reach || ended_reg);
  wire [PEND_W-1:0] burst_beats = pend_reach ? to_boundary : pend_reg;
  wire llr_issue = llr_burst_ready && aw_free && bq_in_ready && !cpl_take;

  assign cpl_req_ready = rst_n && !flush && !cpl_busy_reg && !awvalid_reg && bq_in_ready;

  // Both queues are pushed when an AW is loaded
  assign wq_in_valid = llr_issue || cpl_take;
  assign wq_in_data = cpl_take ? {1'b1, {BURST_LEN_W{1'b0}}} : {1'b0, burst_beats[BURST_LEN_W-1:0] - 1'b1};
  assign bq_in_valid = wq_in_valid;
  assign bq_in_data = cpl_take;

  // W channel
  wire w_is_cpl = wq_out_data[BURST_LEN_W];
  wire [BURST_LEN_W-1:0] w_len = wq_out_data[BURST_LEN_W-1:0];
  wire [FILL_W-1:0] w_fill = beat_out_fill;
  wire w_last = (wbeat_reg == w_len);

  reg [AXI_STRB_W-1:0] llr_strb;
  reg [AXI_STRB_W-1:0] cpl_strb;
  integer strb_lane;
  always @* begin
    for (strb_lane = 0; strb_lane < AXI_STRB_W; strb_lane = strb_lane + 1) begin
      llr_strb[strb_lane] = (w_fill == {FILL_W{1'b0}}) || (strb_lane[FILL_W-1:0] < w_fill);
      cpl_strb[strb_lane] = (strb_lane[FILL_W-1:4] == cpl_slot_reg);
    end
  end

  assign m_axi_wvalid = rst_n && wq_out_valid && (w_is_cpl || beat_out_valid);
  assign m_axi_wdata = w_is_cpl ? {CPL_SLOTS{cpl_data_reg}} : beat_out_data;
  assign m_axi_wstrb = w_is_cpl ? cpl_strb : llr_strb;
  assign m_axi_wlast = w_last;
  assign beat_out_ready = w_fire && !w_is_cpl;
  assign wq_out_ready = w_fire && w_last;

  // B channel, in AW order because every burst uses ID 0
  assign m_axi_bready = rst_n && bq_out_valid;
  assign bq_out_ready = b_fire;
  wire b_is_cpl = bq_out_data;
  // EXOKAY counts as success, like OKAY
  wire b_bad = m_axi_bresp[1];

  always @* begin
    fill_next          = fill_reg;
    ending_next        = ending_reg;
    ended_next         = ended_reg;
    beat_addr_next     = beat_addr_reg;
    pend_next          = pend_reg;
    llr_out_next       = llr_out_reg;
    awvalid_next       = awvalid_reg;
    awaddr_next        = awaddr_reg;
    awlen_next         = awlen_reg;
    wbeat_next         = wbeat_reg;
    cpl_busy_next      = cpl_busy_reg;
    cpl_rsp_valid_next = 1'b0;
    cpl_rsp_err_next   = cpl_rsp_err_reg;
    cpl_rsp_resp_next  = cpl_rsp_resp_reg;
    wr_err_next        = wr_err_reg;
    wr_done_next       = 1'b0;

    // Packing
    if (pack_take) begin
      fill_next = fill_sum[FILL_W-1:0];
    end
    if (llr_end) begin
      ending_next = 1'b1;
    end
    if (ending_reg && stage_empty && (!flush_partial || fill_slot_free)) begin
      fill_next   = {FILL_W{1'b0}};
      ending_next = 1'b0;
      ended_next  = 1'b1;
    end

    // Burst issue
    if (aw_fire) begin
      awvalid_next = 1'b0;
    end
    if (cpl_take) begin
      awvalid_next  = 1'b1;
      awaddr_next   = {cpl_req_addr[AXI_ADDR_W-1:4], {4{1'b0}}};
      awlen_next    = {BURST_LEN_W{1'b0}};
      cpl_busy_next = 1'b1;
    end else if (llr_issue) begin
      awvalid_next   = 1'b1;
      awaddr_next    = {beat_addr_reg, {AXI_BEAT_SHIFT{1'b0}}};
      awlen_next     = burst_beats[BURST_LEN_W-1:0] - 1'b1;
      beat_addr_next = beat_addr_reg + {{(BEAT_ADDR_W - PEND_W) {1'b0}}, burst_beats};
    end
    pend_next = pend_reg + {{(PEND_W - 1) {1'b0}}, buffer_push} -
        (llr_issue ? burst_beats : {PEND_W{1'b0}});
    held_next = held_reg + {{(BUFFER_HELD_W - 1) {1'b0}}, buffer_push} -
        {{(BUFFER_HELD_W - 1) {1'b0}}, (beat_out_valid && beat_out_ready)};

    // Write data
    if (w_fire) begin
      wbeat_next = w_last ? {BURST_LEN_W{1'b0}} : wbeat_reg + 1'b1;
    end

    // Responses
    if (b_fire && b_is_cpl) begin
      cpl_busy_next      = 1'b0;
      cpl_rsp_valid_next = 1'b1;
      cpl_rsp_err_next   = b_bad;
      cpl_rsp_resp_next  = m_axi_bresp;
    end
    llr_out_next = llr_out_reg + {{(OUTSTANDING_W - 1) {1'b0}}, llr_issue} -
        {{(OUTSTANDING_W - 1) {1'b0}}, (b_fire && !b_is_cpl)};
    if (job_start) begin
      wr_err_next = 1'b0;
    end
    if (b_fire && !b_is_cpl && b_bad) begin
      wr_err_next = 1'b1;
    end

    // Job end once every LLR burst has its response
    if (ended_reg && (pend_reg == {PEND_W{1'b0}}) && (llr_out_reg == {OUTSTANDING_W{1'b0}})) begin
      ended_next   = 1'b0;
      wr_done_next = 1'b1;
    end

    // New job
    if (job_start) begin
      beat_addr_next = cfg_llr_addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT];
      fill_next      = {FILL_W{1'b0}};
      ending_next    = 1'b0;
      ended_next     = 1'b0;
    end

    // Queue reset drops everything not yet promised to an accepted AW
    if (flush) begin
      fill_next    = {FILL_W{1'b0}};
      ending_next  = 1'b0;
      ended_next   = 1'b0;
      pend_next    = {PEND_W{1'b0}};
      wr_done_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg          <= {FILL_W{1'b0}};
      ending_reg        <= 1'b0;
      ended_reg         <= 1'b0;
      beat_addr_reg     <= {BEAT_ADDR_W{1'b0}};
      pend_reg          <= {PEND_W{1'b0}};
      llr_out_reg       <= {OUTSTANDING_W{1'b0}};
      awvalid_reg       <= 1'b0;
      awaddr_reg        <= {AXI_ADDR_W{1'b0}};
      awlen_reg         <= {BURST_LEN_W{1'b0}};
      wbeat_reg         <= {BURST_LEN_W{1'b0}};
      cpl_busy_reg      <= 1'b0;
      cpl_rsp_valid_reg <= 1'b0;
      cpl_rsp_err_reg   <= 1'b0;
      cpl_rsp_resp_reg  <= RESP_OKAY;
      wr_err_reg        <= 1'b0;
      wr_done_reg       <= 1'b0;
    end else begin
      fill_reg          <= fill_next;
      ending_reg        <= ending_next;
      ended_reg         <= ended_next;
      beat_addr_reg     <= beat_addr_next;
      pend_reg          <= pend_next;
      llr_out_reg       <= llr_out_next;
      awvalid_reg       <= awvalid_next;
      awaddr_reg        <= awaddr_next;
      awlen_reg         <= awlen_next;
      wbeat_reg         <= wbeat_next;
      cpl_busy_reg      <= cpl_busy_next;
      cpl_rsp_valid_reg <= cpl_rsp_valid_next;
      cpl_rsp_err_reg   <= cpl_rsp_err_next;
      cpl_rsp_resp_reg  <= cpl_rsp_resp_next;
      wr_err_reg        <= wr_err_next;
      wr_done_reg       <= wr_done_next;
    end
  end

  // Buffer slots
  always @(posedge clk) begin
    if (!rst_n || buffer_flush) begin
      fill_slot_reg <= {BUFFER_SLOT_W{1'b0}};
      send_slot_reg <= {BUFFER_SLOT_W{1'b0}};
      held_reg      <= {BUFFER_HELD_W{1'b0}};
    end else begin
      if (buffer_push) begin
        fill_slot_reg <= fill_slot_reg + 1'b1;
      end
      if (beat_out_valid && beat_out_ready) begin
        send_slot_reg <= send_slot_reg + 1'b1;
      end
      held_reg <= held_next;
    end
  end

  // A full beat is sent with every strobe set, a partial one up to its fill
  always @(posedge clk) begin
    if (buffer_push) begin
      buffer_fill[fill_slot_reg] <= beat_complete ? {FILL_W{1'b0}} : fill_reg;
    end
  end

  // Completion entry
  always @(posedge clk) begin
    if (cpl_take) begin
      cpl_data_reg <= cpl_req_data;
      cpl_slot_reg <= cpl_req_addr[AXI_BEAT_SHIFT-1:4];
    end
  end

  gsic_fifo #(
      .WIDTH  (BURST_ENTRY_W),
      .DEPTH  (WR_MAX_OUTSTANDING),
      .COUNT_W(OUTSTANDING_W)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (wq_in_valid),
      .in_ready (wq_in_ready),
      .in_data  (wq_in_data),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data (wq_out_data),
      .count    (wq_count)
  );

  gsic_fifo #(
      .WIDTH  (1),
      .DEPTH  (WR_MAX_OUTSTANDING),
      .COUNT_W(OUTSTANDING_W)
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (bq_in_valid),
      .in_ready (bq_in_ready),
      .in_data  (bq_in_data),
      .out_valid(bq_out_valid),
      .out_ready(bq_out_ready),
      .out_data (bq_out_data),
      .count    (bq_count)
  );

  // AW outputs
  assign m_axi_awvalid = rst_n && awvalid_reg;
  assign m_axi_awid = {AXI_ID_W{1'b0}};
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = {{(AXI_LEN_W - BURST_LEN_W) {1'b0}}, awlen_reg};
  assign m_axi_awsize = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_DEFAULT;
  assign m_axi_awprot = AXI_PROT_DEFAULT;

  assign wr_idle = !awvalid_reg && !bq_out_valid && !beat_out_valid && (fill_reg == {FILL_W{1'b0}}) &&
      stage_empty && !ending_reg && !ended_reg && !cpl_rsp_valid_reg;
  assign wr_done = wr_done_reg;
  assign wr_err = wr_err_reg;
  assign cpl_rsp_valid = cpl_rsp_valid_reg;
  assign cpl_rsp_err = cpl_rsp_err_reg;
  assign cpl_rsp_resp = cpl_rsp_resp_reg;

endmodule
