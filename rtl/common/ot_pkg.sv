// Definitions shared by every block of the project: capture-path defaults,
// the global configuration, the record's common fields, the capture states
// and the default AXI4 write structs. Each unit uses only some of these.
/* verilator lint_off UNUSEDPARAM */
package ot_pkg;

  // ---------------------------------------------------------------- defaults
  localparam int unsigned NHitDefault = 4;  // capture controller's hit inputs
  localparam int unsigned PreDepthDefault = 32;
  localparam int unsigned BurstLenDefault = 16;
  localparam int unsigned MaxOutstandingDefault = 2;

  // -------------------------------------------------------- fixed widths
  localparam int unsigned TsW = 40;  // time base
  localparam int unsigned PreDepthW = 6;  // pre_depth field, 0..32
  localparam int unsigned FlushTimeoutW = 16;  // flush_timeout field, clocks
  localparam int unsigned PostCountW = 32;  // post_count field, records
  localparam int unsigned TrigCountW = 16;  // trig_count field, events
  localparam int unsigned LostCountW = 3;
  // An item is one record or up to ItemMaxLimit consecutive records of one
  // event; push_len carries its record count with its head.
  localparam int unsigned ItemMaxLimit = 4;
  localparam int unsigned ItemLenW = 3;
  localparam int unsigned RecW = 64;
  localparam int unsigned RecBytes = RecW / 8;
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiBoundaryBytes = 4096;  // INCR bursts never cross it
  localparam int unsigned AxiMaxBurstLen = 256;
  localparam int unsigned RingBitsMax = 4096;  // the on-chip array limit of the capture buffer

  // A synchronized line is two flops behind its pin; a block takes this many
  // counts off the time base so that a timestamp names the clock cycle in
  // which the pin was first sampled at its new level.
  localparam int unsigned TsSyncLatency = 2;

  // ------------------------------------------------------------------ enums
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

  // ------------------------------------------------- global configuration
  typedef struct packed {
    logic [AxiAddrW-1:0]      ring_base;      // byte address, multiple of 8
    logic [AxiAddrW-1:0]      ring_size;      // bytes, multiple of 8
    logic [PreDepthW-1:0]     pre_depth;      // 0..PRE_DEPTH, clamped
    trig_mode_e               trig_mode;
    logic [FlushTimeoutW-1:0] flush_timeout;  // clocks, 0: write at once
    logic [PostCountW-1:0]    post_count;     // records after the trigger record, 0: no limit
    logic [TrigCountW-1:0]    trig_count;     // event that fires the trigger, 0 and 1: first
  } glb_cfg_t;

  localparam glb_cfg_t GlbCfgReset = '{
      ring_base: '0,
      ring_size: '0,
      pre_depth: '0,
      trig_mode: TRIG_LEVEL,
      flush_timeout: '0,
      post_count: '0,
      trig_count: '0
  };

  // ------------------------------------------------------------------ record
  // The fields the capture path reads or writes sit at the same positions in
  // every block's record; the other bits are the block's own layout.
  typedef struct packed {
    logic                  item_cont;   // 63: another record of this item follows
    logic [1:0]            blk_hi;      // 62:61
    logic [LostCountW-1:0] lost_count;  // 60:58
    logic                  blk_mid;     // 57
    logic                  lost;        // 56
    logic                  trigger;     // 55
    logic [54:0]           blk_lo;      // 54:0
  } rec_t;

  localparam int unsigned RecTriggerBit = 55;
  localparam int unsigned RecLostBit = 56;
  localparam int unsigned RecLostCountLsb = 58;
  localparam int unsigned RecItemContBit = 63;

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
