// No read at or past a read cut, on the AXI4 read ports of gsic_top. The case
// names the beats at or past its cut with rd_fence lines in setup.txt.
module gsic_cut_checker #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,
    input wire [           1:0] m_axi_rresp
);
  import gsic_tb_pkg::*;

  // Bursts whose ARVALID rises within this many cycles of the error beat may
  // still go out, at most LATE_BURSTS of them
  localparam longint LATE_CYCLES = 2;
  localparam int LATE_BURSTS = 2;

  longint unsigned now;
  longint unsigned offered;
  longint unsigned error_cycle;
  bit              error_seen;
  bit              ar_waiting;
  int unsigned     late_count;

  function automatic bit fenced(longint unsigned address, int unsigned beats);
    longint unsigned last = address + longint'(beats) * BEAT_BYTES - 1;
    if (setup == null) return 0;
    foreach (setup.rd_fences[f]) begin
      if (address < setup.rd_fences[f].base + setup.rd_fences[f].size &&
          setup.rd_fences[f].base <= last)
        return 1;
    end
    return 0;
  endfunction

  wire error_beat = m_axi_rvalid && m_axi_rready && m_axi_rresp >= 2'b10;

  always @(posedge clk) begin
    if (!rst_n) begin
      now         <= 0;
      offered     <= 0;
      error_cycle <= 0;
      error_seen  <= 0;
      ar_waiting  <= 0;
      late_count  <= 0;
    end else begin
      now <= now + 1;
      if (m_axi_arvalid && !ar_waiting) offered <= now;
      ar_waiting <= m_axi_arvalid && !m_axi_arready;

      if (error_beat && !error_seen) begin
        error_seen  <= 1;
        error_cycle <= now;
        if (setup != null && setup.rd_fences.size() != 0) hit("rd_cut_fenced");
      end

      if (m_axi_arvalid && m_axi_arready && (error_seen || error_beat)) begin
        if (fenced(longint'(m_axi_araddr), int'(m_axi_arlen) + 1)) begin
          if ((ar_waiting ? offered : now) > (error_seen ? error_cycle : now) + LATE_CYCLES)
            fail($sformatf(
                 "read burst at %h issued at or past the read cut, %0d cycles after the error beat",
                 m_axi_araddr,
                 now - error_cycle
                 ));
          if (late_count + 1 > LATE_BURSTS)
            fail($sformatf(
                 "read burst at %h is the third at or past the read cut after the error beat",
                 m_axi_araddr
                 ));
          late_count <= late_count + 1;
          hit("rd_cut_late_burst");
        end
      end
    end
  end

endmodule
