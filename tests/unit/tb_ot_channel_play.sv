// Test harness: LANES independent ot_channel instances (each with its own
// reset and a 40-bit timestamp counter on ts_i), each playing a line that
// the test describes in files, with the clock made here: a long sweep runs
// without the test taking part in every line change.
//
// The test writes three files of 64-bit words (big-endian), names their
// folder on dir_i and changes run_i; at the next falling clock edge the
// bench loads them, plays every lane to its end, writes records.txt there
// and then sets done_o to run_i. A lane plays a sequence of segments. Each
// segment resets the lane's channel and counter for ResetCycles rising
// edges, released between two edges (the next rising edge is edge 0 of the
// segment, so that ts_i holds c + 1 in segment cycle c, as in
// tb_ot_channel), offers the segment's configuration on pend_cfg_i / pend_i
// from the middle of cycle PendCycle until the adoption (as ot_cfg_shadow
// drives it), and then plays the segment's frames and pulses, their times
// counted from the adoption cycle A (relative cycle r is segment cycle
// A + r). rx_i in a cycle is the level that the rising edge starting it
// samples: the frame level, inverted during a pulse. frame_ready_i is 1, so
// every frame is taken in its first valid cycle; ts_clear_i and capture_i
// are 0, fire_i is 1.
//
// lanes.bin, one word per lane: its first word of frames.bin in [63:32], of
// pulses.bin in [31:0].
// frames.bin, per lane, per segment:
//   header  {4'h1, 60'b0}, then the ch_cfg_t in two words (cfg[125:64],
//           cfg[63:0]) and the bit time in cycles, a 32.32 fixed-point number
//   frame   {4'h2, width[3:0], levels[15:0], 40'b0}, then t0 (32.32, relative
//           cycles): bit j of the frame (levels[j], bit 0 the start bit) is
//           rx_i in the cycles c with c >= t0 + j * bit time, up to the next
//           bit; frames in time order, none starting before the last ended
//   end     {4'h3, 12'b0, end[47:0]}: the segment ends after relative cycle
//           end, once its frames and pulses are played
// and after the lane's last segment {4'hf, 60'b0}.
// pulses.bin, per lane, per segment: {4'h2, length[7:0], 4'b0, first[47:0]}
// inverts rx_i in relative cycles first .. first + length - 1 (in time order,
// apart), then {4'h3, 60'b0}.
// records.txt: one line per event, "<lane> <segment> <kind> <cycle>
// [<value>]" in segment cycles: A the adoption (value: the cycle in which
// pend_i rose), F frame_valid_o (value: frame_o in hex), H hit_o, E the
// segment's last cycle.
module tb_ot_channel_play
  import ot_pkg::*;
  import ot_uart_pkg::*;
#(
    parameter int unsigned OVERSAMPLE = OversampleDefault,
    parameter int unsigned ACC_W = AccWDefault,
    parameter int unsigned LANES = 16,
    parameter int unsigned FRAME_WORDS = 1 << 19,
    parameter int unsigned PULSE_WORDS = 1 << 18
) (
    // The test sees these ports only (the build keeps the rest private).
    input logic [8*512-1:0] dir_i  /*verilator public_flat_rw*/,  // folder of the files, a string
    input logic [31:0] run_i  /*verilator public_flat_rw*/,  // a change starts a run
    output logic [31:0] done_o  /*verilator public_flat_rw*/  // run_i of the last run done
);

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned PendCycle = 2;
  localparam logic [3:0] KindSegment = 4'h1;
  localparam logic [3:0] KindFrame = 4'h2;
  localparam logic [3:0] KindEnd = 4'h3;
  localparam logic [3:0] KindLast = 4'hf;

  // Initialized where declared, so that time 0 has no clock edge.
  logic clk = 1'b0;
  always #10 clk = ~clk;

  // The files' words.
  logic [63:0] fmem[FRAME_WORDS];
  logic [63:0] pmem[PULSE_WORDS];
  logic [63:0] lmem[LANES];

  // The channels' ports.
  ch_cfg_t pend_cfg[LANES];
  frame_t frame[LANES];
  logic [LANES-1:0] rst_n, rx, pend, adopt, hit, frame_valid;
  logic [LANES-1:0] adopt_q;  // adopt_o in the cycle before

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [TsW-1:0] ts_q;
    logic           inflight;

    always_ff @(posedge clk or negedge rst_n[lane]) begin
      if (!rst_n[lane]) begin
        ts_q <= '0;
      end else begin
        ts_q <= ts_q + 1'b1;
      end
    end

    ot_channel #(
        .OVERSAMPLE(OVERSAMPLE),
        .ACC_W(ACC_W)
    ) u_channel (
        .clk_i(clk),
        .rst_ni(rst_n[lane]),
        .rx_i(rx[lane]),
        .pend_cfg_i(pend_cfg[lane]),
        .pend_i(pend[lane]),
        .ts_i(ts_q),
        .ts_clear_i(1'b0),
        .capture_i(1'b0),
        .fire_i(1'b1),
        .frame_ready_i(1'b1),
        .adopt_o(adopt[lane]),
        .hit_o(hit[lane]),
        .inflight_o(inflight),
        .frame_valid_o(frame_valid[lane]),
        .frame_o(frame[lane])
    );
  end

  always_ff @(posedge clk) begin
    adopt_q <= adopt;
  end

  // Per lane: where it reads, what it plays, which cycle it is in.
  typedef enum logic [2:0] {
    L_IDLE,
    L_RESET,
    L_ADOPT,
    L_PLAY,
    L_DONE
  } lane_state_e;

  lane_state_e        state    [LANES];
  int unsigned        fptr     [LANES];
  int unsigned        pptr     [LANES];
  int unsigned        seg      [LANES];
  // the segment cycle, of the last rising edge until the inputs for the
  // next are set
  longint             cycle    [LANES];
  longint             adopt_at [LANES];  // A, -1 before the adoption
  longint             pend_at  [LANES];
  logic        [63:0] bit_time [LANES];
  longint             seg_end  [LANES];
  // the frame being played and the next one
  logic               f_on     [LANES];
  logic        [15:0] f_levels [LANES];
  logic        [ 3:0] f_width  [LANES];
  logic        [ 3:0] f_bit    [LANES];
  logic        [63:0] f_next   [LANES];  // start of the next bit (32.32, relative)
  logic               n_have   [LANES];
  logic        [15:0] n_levels [LANES];
  logic        [ 3:0] n_width  [LANES];
  logic        [63:0] n_t0     [LANES];
  // the next pulse
  logic               p_have   [LANES];
  longint             p_first  [LANES];
  longint             p_last   [LANES];

  int                 out_fd;
  logic        [31:0] run_seen;
  string              dir;

  // The next frame of the lane's segment, if any (the word at fptr).
  function automatic void fetch_frame(int unsigned lane);
    logic [63:0] word;
    word = fmem[fptr[lane]];
    if (word[63:60] == KindFrame) begin
      n_have[lane]   = 1'b1;
      n_width[lane]  = word[59:56];
      n_levels[lane] = word[55:40];
      n_t0[lane]     = fmem[fptr[lane]+1];
      fptr[lane]     = fptr[lane] + 2;
    end else if (word[63:60] == KindEnd) begin
      n_have[lane]  = 1'b0;
      seg_end[lane] = longint'(word[47:0]);
      fptr[lane]    = fptr[lane] + 1;
    end else begin
      $fatal(1, "lane %0d: word %0d is no frame or end: %h", lane, fptr[lane], word);
    end
  endfunction

  function automatic void fetch_pulse(int unsigned lane);
    logic [63:0] word;
    word = pmem[pptr[lane]];
    if (word[63:60] == KindFrame) begin
      p_have[lane]  = 1'b1;
      p_first[lane] = longint'(word[47:0]);
      p_last[lane]  = longint'(word[47:0]) + longint'(word[59:52]) - 1;
      pptr[lane]    = pptr[lane] + 1;
    end else if (word[63:60] == KindEnd) begin
      p_have[lane] = 1'b0;
      pptr[lane]   = pptr[lane] + 1;
    end else begin
      $fatal(1, "lane %0d: word %0d is no pulse or end: %h", lane, pptr[lane], word);
    end
  endfunction

  // A segment starts at the word at fptr, or the lane is done: reset from
  // here, between edges, for ResetCycles rising edges.
  function automatic void begin_segment(int unsigned lane);
    logic [63:0] word;
    word = fmem[fptr[lane]];
    if (word[63:60] == KindLast) begin
      state[lane] = L_DONE;
      return;
    end
    if (word[63:60] != KindSegment) begin
      $fatal(1, "lane %0d: word %0d is no segment header: %h", lane, fptr[lane], word);
    end
    pend_cfg[lane] = ch_cfg_t'({fmem[fptr[lane]+1], fmem[fptr[lane]+2]});
    bit_time[lane] = fmem[fptr[lane]+3];
    fptr[lane]     = fptr[lane] + 4;
    rst_n[lane]    = 1'b0;
    pend[lane]     = 1'b0;
    rx[lane]       = 1'b1;
    cycle[lane]    = -longint'(ResetCycles) - 1;
    adopt_at[lane] = -1;
    seg_end[lane]  = -1;
    f_on[lane]     = 1'b0;
    n_have[lane]   = 1'b0;
    p_have[lane]   = 1'b0;
    state[lane]    = L_RESET;
  endfunction

  // The level of rx_i in relative cycle rel.
  function automatic logic level_at(int unsigned lane, longint rel);
    logic [63:0] now_q;
    logic        level;
    now_q = 64'(rel) << 32;
    if (!f_on[lane] && n_have[lane] && now_q >= n_t0[lane]) begin
      f_on[lane]     = 1'b1;
      f_levels[lane] = n_levels[lane];
      f_width[lane]  = n_width[lane];
      f_bit[lane]    = '0;
      f_next[lane]   = n_t0[lane] + bit_time[lane];
      fetch_frame(lane);
    end
    while (f_on[lane] && now_q >= f_next[lane]) begin
      if (f_bit[lane] + 1 == f_width[lane]) begin
        f_on[lane] = 1'b0;
        // a frame right behind starts where this one ends
        if (n_have[lane] && now_q >= n_t0[lane]) begin
          f_on[lane]     = 1'b1;
          f_levels[lane] = n_levels[lane];
          f_width[lane]  = n_width[lane];
          f_bit[lane]    = '0;
          f_next[lane]   = n_t0[lane] + bit_time[lane];
          fetch_frame(lane);
        end
      end else begin
        f_bit[lane]  = f_bit[lane] + 1;
        f_next[lane] = f_next[lane] + bit_time[lane];
      end
    end
    level = f_on[lane] ? f_levels[lane][f_bit[lane]] : 1'b1;
    while (p_have[lane] && rel > p_last[lane]) begin
      fetch_pulse(lane);
    end
    if (p_have[lane] && rel >= p_first[lane]) begin
      level = !level;
    end
    return level;
  endfunction

  initial begin
    done_o   = '0;
    run_seen = '0;
    out_fd   = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      state[lane]    = L_IDLE;
      rst_n[lane]    = 1'b0;
      rx[lane]       = 1'b1;
      pend[lane]     = 1'b0;
      pend_cfg[lane] = ChCfgReset;
    end
  end

  // Everything changes between edges: records of the cycle that has just
  // begun, then the inputs for the next rising edge.
  always @(negedge clk) begin
    if (run_i != run_seen) begin
      run_seen = run_i;
      dir = $sformatf("%0s", dir_i);
      load_file({dir, "/lanes.bin"}, 0);
      load_file({dir, "/frames.bin"}, 1);
      load_file({dir, "/pulses.bin"}, 2);
      if (out_fd != 0) begin
        $fclose(out_fd);
      end
      out_fd = $fopen({dir, "/records.txt"}, "w");
      if (out_fd == 0) begin
        $fatal(1, "cannot write %0s/records.txt", dir);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        fptr[lane] = int'(lmem[lane][63:32]);
        pptr[lane] = int'(lmem[lane][31:0]);
        seg[lane]  = 0;
        begin_segment(lane);
      end
    end else if (done_o != run_seen) begin
      automatic bit all_done = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        longint rel;
        case (state[lane])
          L_RESET: begin
            // cycle: the segment cycle now, then that of the next rising edge
            cycle[lane] = cycle[lane] + 1;
            if (cycle[lane] == 0) begin
              rst_n[lane] = 1'b1;
            end
            if (cycle[lane] == longint'(PendCycle) + 1) begin
              pend[lane]    = 1'b1;
              pend_at[lane] = cycle[lane] - 1;
              state[lane]   = L_ADOPT;
            end
          end
          L_ADOPT: begin
            // adopt_o is combinational from pend_i, set between edges: the
            // adoption is the cycle before the one whose edge took it
            if (adopt_q[lane]) begin
              adopt_at[lane] = cycle[lane] - 1;
              $fwrite(out_fd, "%0d %0d A %0d %0d\n", lane, seg[lane], adopt_at[lane],
                      pend_at[lane]);
              fetch_frame(lane);
              fetch_pulse(lane);
              state[lane] = L_PLAY;
            end
            cycle[lane] = cycle[lane] + 1;
            if (adopt_at[lane] >= 0) begin
              pend[lane] = 1'b0;
              rx[lane]   = level_at(lane, cycle[lane] - adopt_at[lane]);
            end
          end
          L_PLAY: begin
            if (frame_valid[lane]) begin
              $fwrite(out_fd, "%0d %0d F %0d %h\n", lane, seg[lane], cycle[lane], frame[lane]);
            end
            if (hit[lane]) begin
              $fwrite(out_fd, "%0d %0d H %0d\n", lane, seg[lane], cycle[lane]);
            end
            rel = cycle[lane] - adopt_at[lane];
            if (rel > seg_end[lane] && !n_have[lane] && !f_on[lane] && !p_have[lane]) begin
              $fwrite(out_fd, "%0d %0d E %0d\n", lane, seg[lane], cycle[lane]);
              seg[lane] = seg[lane] + 1;
              begin_segment(lane);
            end else begin
              cycle[lane] = cycle[lane] + 1;
              rx[lane]    = level_at(lane, rel + 1);
            end
          end
          default: ;
        endcase
        if (state[lane] != L_DONE) begin
          all_done = 1'b0;
        end
      end
      if (all_done) begin
        $fflush(out_fd);
        done_o = run_seen;
      end
    end
  end

  task automatic load_file(input string name, input int which);
    int fd;
    int got;
    fd = $fopen(name, "rb");
    if (fd == 0) begin
      $fatal(1, "cannot read %0s", name);
    end
    case (which)
      0: got = $fread(lmem, fd);
      1: got = $fread(fmem, fd);
      default: got = $fread(pmem, fd);
    endcase
    $fclose(fd);
    if (got <= 0) begin
      $fatal(1, "nothing read from %0s", name);
    end
  endtask

endmodule
