// AXI4 write-channel protocol checker for the odeon_trig harnesses: counts
// violations and the issued bursts and responses for the Python side. Plain
// SystemVerilog without ot_pkg, so that Icarus compiles it for the netlist
// harness too. Guarded: a harness includes it, a build may also list it.
`ifndef AXI_WRITE_CHECKER_SV
`define AXI_WRITE_CHECKER_SV

module axi_write_checker #(
    parameter int unsigned       BURST_LEN       = 16,
    parameter int unsigned       MAX_OUTSTANDING = 2,
    // the fixed AW attributes the master must present (its parameter defaults)
    parameter logic        [3:0] AW_ID           = 4'd0,
    parameter logic        [3:0] AW_CACHE        = 4'b0011,
    parameter logic        [2:0] AW_PROT         = 3'b000,
    // A two-state simulator's start-up evaluation at time 0 can show a clock
    // edge while every flop and port still holds its random start value; a
    // four-state one starts from X and reset, so it checks from time 0 on.
    parameter bit                SKIP_TIME_ZERO  = 1'b1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [ 3:0] m_axi_awid,
    input  logic [31:0] m_axi_awaddr,
    input  logic [ 7:0] m_axi_awlen,
    input  logic [ 2:0] m_axi_awsize,
    input  logic [ 1:0] m_axi_awburst,
    input  logic        m_axi_awlock,
    input  logic [ 3:0] m_axi_awcache,
    input  logic [ 2:0] m_axi_awprot,
    input  logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    input  logic [63:0] m_axi_wdata,
    input  logic [ 7:0] m_axi_wstrb,
    input  logic        m_axi_wlast,
    input  logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    input  logic        m_axi_bvalid,
    input  logic        m_axi_bready,
    output logic [15:0] axi_violations_o,
    output logic [15:0] aw_count_o,
    output logic [15:0] b_count_o,
    // address and length of the burst issued last
    output logic [31:0] aw_last_addr_o,
    output logic [ 7:0] aw_last_len_o
);

  // Payload of a request held while VALID and not READY; burst lengths in
  // issue order and in AW-handshake order; beats of the burst under way.
  logic               aw_hold_q;
  logic        [31:0] aw_addr_q;
  logic        [ 7:0] aw_len_q;
  logic               w_hold_q;
  logic        [63:0] w_data_q;
  logic               w_last_q;
  int unsigned        issue_lens [$];
  int unsigned        aw_lens    [$];
  int unsigned        w_bursts   [$];
  int unsigned        beat_count;
  int unsigned        issued;
  int unsigned        answered;
  int unsigned        violations;
  logic               aw_hs;
  logic               w_hs;
  logic               b_hs;
  logic               aw_new;

  assign aw_hs  = m_axi_awvalid && m_axi_awready;
  assign w_hs   = m_axi_wvalid && m_axi_wready;
  assign b_hs   = m_axi_bvalid && m_axi_bready;
  assign aw_new = m_axi_awvalid && !aw_hold_q;

  task automatic violation(input string what);
    if (!SKIP_TIME_ZERO || $time != 0) begin
      violations++;
      $display("%t AXI violation: %s", $time, what);
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_hold_q      <= 1'b0;
      w_hold_q       <= 1'b0;
      aw_addr_q      <= '0;
      aw_len_q       <= '0;
      w_data_q       <= '0;
      w_last_q       <= 1'b0;
      beat_count     <= 0;
      issued         <= 0;
      answered       <= 0;
      aw_last_addr_o <= '0;
      aw_last_len_o  <= '0;
      issue_lens.delete();
      aw_lens.delete();
      w_bursts.delete();
    end else begin
      if (aw_hold_q && !(m_axi_awvalid && m_axi_awaddr == aw_addr_q && m_axi_awlen == aw_len_q))
        violation("AW dropped or changed while stalled");
      if (w_hold_q && !(m_axi_wvalid && m_axi_wdata == w_data_q && m_axi_wlast == w_last_q))
        violation("W dropped or changed while stalled");
      // X or Z counts as not high in a four-state simulator.
      if (m_axi_bready !== 1'b1) violation("BREADY not high");
      // Queues hold no pair here, so an unfinished burst with its AW known
      // is the one at the head of aw_lens.
      if (w_hs && !m_axi_wlast && w_bursts.size() == 0 && aw_lens.size() > 0 &&
          beat_count + 1 >= aw_lens[0])
        violation("WLAST missing");
      if (m_axi_awvalid) begin
        if (m_axi_awsize != 3'd3 || m_axi_awburst != 2'b01 || m_axi_awid != AW_ID ||
            m_axi_awlock || m_axi_awcache != AW_CACHE || m_axi_awprot != AW_PROT)
          violation("AW fixed field");
        if (32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * 8 > 4096)
          violation("burst crosses 4 KB");
        if (m_axi_awaddr[2:0] != '0) violation("unaligned AWADDR");
        if (32'(m_axi_awlen) + 1 > BURST_LEN) violation("burst longer than BURST_LEN");
      end
      if (m_axi_wvalid && m_axi_wstrb != 8'hFF) violation("WSTRB not all ones");
      aw_hold_q <= m_axi_awvalid && !m_axi_awready;
      w_hold_q  <= m_axi_wvalid && !m_axi_wready;
      aw_addr_q <= m_axi_awaddr;
      aw_len_q  <= m_axi_awlen;
      w_data_q  <= m_axi_wdata;
      w_last_q  <= m_axi_wlast;
      if (aw_new) begin
        aw_last_addr_o <= m_axi_awaddr;
        aw_last_len_o  <= m_axi_awlen;
        if (issued - answered >= MAX_OUTSTANDING) violation("too many bursts outstanding");
        issued <= issued + 1;
        issue_lens.push_back(32'(m_axi_awlen) + 1);
      end
      if (b_hs) begin
        if (answered >= issued) violation("B without a burst");
        answered <= answered + 1;
      end
      if (aw_hs) aw_lens.push_back(32'(m_axi_awlen) + 1);
      // Each beat against the length of the oldest burst issued: the design
      // presents a burst's AW no later than its first W beat.
      if (w_hs) begin
        if (issue_lens.size() == 0) violation("W beat with no AW issued");
        else if (m_axi_wlast != (beat_count + 1 == issue_lens[0]))
          violation($sformatf(
                    "WLAST %0d on beat %0d of %0d", m_axi_wlast, beat_count + 1, issue_lens[0]));
        if (m_axi_wlast) begin
          w_bursts.push_back(beat_count + 1);
          beat_count <= 0;
          if (issue_lens.size() != 0) void'(issue_lens.pop_front());
        end else begin
          beat_count <= beat_count + 1;
        end
      end
      // Pair each burst's beat count with its AWLEN, in handshake order.
      if (aw_lens.size() > 0 && w_bursts.size() > 0) begin
        if (aw_lens[0] != w_bursts[0])
          violation($sformatf("burst of AWLEN+1 = %0d got %0d beats", aw_lens[0], w_bursts[0]));
        void'(aw_lens.pop_front());
        void'(w_bursts.pop_front());
      end
    end
  end

  initial violations = 0;
  assign axi_violations_o = violations[15:0];
  assign aw_count_o   = issued[15:0];
  assign b_count_o    = answered[15:0];

endmodule

`endif
