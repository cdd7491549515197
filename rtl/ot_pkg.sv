// odeon-trig shared definitions: parameter defaults, configuration, frame and
// record types, record field positions and the default AXI4 write structs.
// Each unit and testbench uses only some of these constants.
/* verilator lint_off UNUSEDPARAM */
package ot_pkg;

  // ---------------------------------------------------------------- defaults
  localparam int unsigned NChDefault = 4;
  localparam int unsigned OversampleDefault = 16;
  localparam int unsigned AccWDefault = 24;
  // Legal ACC_W range; baud_inc is declared at the widest and a channel uses
  // its low ACC_W bits.
  localparam int unsigned AccWMin = 16;
  localparam int unsigned AccWMax = 32;
  localparam int unsigned PreDepthDefault = 32;
  localparam int unsigned BurstLenDefault = 16;
  localparam int unsigned MaxOutstandingDefault = 2;

  // -------------------------------------------------------- fixed widths
  localparam int unsigned TsW = 40;  // timestamp counter and record field
  localparam int unsigned DataW = 9;  // widest frame
  localparam int unsigned ChW = 3;  // channel field, N_CH <= 8
  localparam int unsigned PatBytes = 4;  // pattern sequence length limit
  localparam int unsigned HistDepth = PatBytes - 1;  // good frames kept
  localparam int unsigned IdleGapW = 8;  // idle_gap in bit times
  localparam int unsigned PreDepthW = 6;  // pre_depth field, 0..32
  localparam int unsigned FlushTimeoutW = 16;  // flush_timeout field, clocks
  localparam int unsigned PostCountW = 32;  // post_count field, records
  localparam int unsigned TrigCountW = 16;  // trig_count field, events
  localparam int unsigned LostCountW = 3;
  localparam int unsigned DataBitsMin = 5;
  localparam int unsigned DataBitsMax = 9;
  localparam int unsigned RecW = 64;
  localparam int unsigned RecBytes = RecW / 8;
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiBoundaryBytes = 4096;  // INCR bursts never cross it
  localparam int unsigned AxiMaxBurstLen = 256;

  // The synchronized line is two flops behind rx_i; the packer takes this
  // many counts off the latched counter so that a record's timestamp names
  // the clock cycle in which rx_i was first sampled low.
  localparam int unsigned TsSyncLatency = 2;

  // ------------------------------------------------------------------ enums
  typedef enum logic [1:0] {
    PAR_NONE = 2'd0,
    PAR_EVEN = 2'd1,
    PAR_ODD  = 2'd2
    // code 3 is not named: it is treated as PAR_NONE
  } parity_e;

  typedef enum logic {
    TRIG_LEVEL = 1'b0,
    TRIG_PULSE = 1'b1
  } trig_mode_e;

  typedef enum logic [2:0] {
    CAP_IDLE      = 3'd0,
    CAP_PRETRIG   = 3'd1,
    CAP_TRIGGERED = 3'd2,
    CAP_FLUSH     = 3'd3,
    CAP_HALTED    = 3'd4
  } cap_state_e;

  // ---------------------------------------------------------- configuration
  typedef struct packed {
    logic                           enable;
    logic [AccWMax-1:0]             baud_inc;         // low ACC_W bits used
    logic [3:0]                     data_bits;        // 5..9, clamped
    parity_e                        parity;
    logic                           two_stop;         // 0: one stop bit, 1: two
    logic [2:0]                     pat_len;          // 0..4, above 4 means 4
    logic [PatBytes-1:0][DataW-1:0] pat_byte;         // [0] is first in time
    logic [PatBytes-1:0][DataW-1:0] pat_mask;         // 1: compare this bit
    logic                           trig_parity_en;
    logic                           trig_framing_en;
    logic                           trig_break_en;
    logic [IdleGapW-1:0]            idle_gap;         // bit times, 0: off
  } ch_cfg_t;

  typedef struct packed {
    logic [AxiAddrW-1:0]      ring_base;      // byte address, multiple of 8
    logic [AxiAddrW-1:0]      ring_size;      // bytes, multiple of 8
    logic [PreDepthW-1:0]     pre_depth;      // 0..PRE_DEPTH, clamped
    trig_mode_e               trig_mode;
    logic [FlushTimeoutW-1:0] flush_timeout;  // clocks, 0: write at once
    logic [PostCountW-1:0]    post_count;     // records after the trigger record, 0: no limit
    logic [TrigCountW-1:0]    trig_count;     // event that fires the trigger, 0 and 1: first
  } glb_cfg_t;

  typedef struct packed {
    ch_cfg_t [NChDefault-1:0] ch;
    glb_cfg_t                 glb;
  } cfg_t;

  localparam ch_cfg_t ChCfgReset = '{
      enable: 1'b0,
      baud_inc: '0,
      data_bits: 4'd8,
      parity: PAR_NONE,
      two_stop: 1'b0,
      pat_len: 3'd0,
      pat_byte: '0,
      pat_mask: '0,
      trig_parity_en: 1'b0,
      trig_framing_en: 1'b0,
      trig_break_en: 1'b0,
      idle_gap: '0
  };

  localparam glb_cfg_t GlbCfgReset = '{
      ring_base: '0,
      ring_size: '0,
      pre_depth: '0,
      trig_mode: TRIG_LEVEL,
      flush_timeout: '0,
      post_count: '0,
      trig_count: '0
  };

  // ------------------------------------------------------ receiver -> packer
  typedef struct packed {
    logic [TsW-1:0]   ts;           // counter latched at the start edge
    logic [DataW-1:0] data;         // LSB aligned, unused bits 0
    logic             parity_err;
    logic             framing_err;
    logic             brk;
    logic             trigger;      // met an enabled trigger condition
    logic             gap;
    logic             capt;         // stop strobe came while capturing: kept past a disarm
  } frame_t;

  // ------------------------------------------------------------------ record
  typedef struct packed {
    logic [2:0]            reserved;     // 63:61
    logic [LostCountW-1:0] lost_count;   // 60:58
    logic                  gap;          // 57
    logic                  lost;         // 56
    logic                  trigger;      // 55
    logic                  brk;          // 54
    logic                  framing_err;  // 53
    logic                  parity_err;   // 52
    logic [ChW-1:0]        channel;      // 51:49
    logic [DataW-1:0]      data;         // 48:40
    logic [TsW-1:0]        ts;           // 39:0
  } rec_t;

  localparam int unsigned RecTsLsb = 0;
  localparam int unsigned RecDataLsb = 40;
  localparam int unsigned RecChannelLsb = 49;
  localparam int unsigned RecParityErrBit = 52;
  localparam int unsigned RecFramingErrBit = 53;
  localparam int unsigned RecBreakBit = 54;
  localparam int unsigned RecTriggerBit = 55;
  localparam int unsigned RecLostBit = 56;
  localparam int unsigned RecGapBit = 57;
  localparam int unsigned RecLostCountLsb = 58;

  // ------------------------------------------------------------ AXI4 write
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize8Bytes = 3'd3;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  // Burst attributes: one ID; memory writes normal non-cacheable bufferable;
  // unprivileged, secure, data access.
  localparam logic [AxiIdW-1:0] AwIdDefault = '0;
  localparam logic [3:0] AwCacheDefault = 4'b0011;
  localparam logic [2:0] AwProtDefault = 3'b000;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } axi_aw_t;

  typedef struct packed {
    logic [AxiDataW-1:0]   data;
    logic [AxiDataW/8-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    axi_aw_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
  } axi_req_t;

  typedef struct packed {
    logic              aw_ready;
    logic              w_ready;
    logic [AxiIdW-1:0] b_id;
    logic [1:0]        b_resp;
    logic              b_valid;
  } axi_rsp_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
