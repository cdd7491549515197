# Mutants: deliberate test bugs

These are deliberate test bugs: one-line faults planted in a copy of the RTL
to check that the tests notice them. None of them is ever applied to the
work tree or the product. `make mutants` applies each row to its own copy of
the repository and runs the named test there; `make mutants-draw` draws the
lines again from the seed below on the RTL as it stands and rewrites this
table (results are cleared; run `make mutants` again).

Draw: candidate lines are the synthesizable lines of `rtl/common/*.sv` and
`rtl/uart/*.sv` except the packages (inside `always` blocks and `assign` statements, outside the
assertion sections and the reset branches, no loop headers: reset values are
the reset tests' and the netlist X check's). A line with a boolean or
compare operator is a *control* line (its first such operator is flipped);
any other line with an arithmetic operator or constant is a *data* line (the
first is changed). Each list is shuffled once with
`shuf --random-source=FILE` and the first 15 of each are taken. FILE
is 64 KiB: the SHA-256 digests of `"odeon-trig-mutants-1 i"` for i = 0..2047,
concatenated (seed `odeon-trig-mutants-1`); the same bytes come from

    for i in $(seq 0 2047); do printf '%s %d' odeon-trig-mutants-1 $i | sha256sum | cut -c1-64; done | xxd -r -p > FILE

Test: the unit's own test, narrowed after the draw to the case or cases that
catch the fault (`test:variant::case`), so that the run stays short; a fault
drawn again keeps its test. Every test of the column must also pass on the
unchanged tree: `make mutants` takes that from the last `make test` when its
manifest shows the same tree and a complete, passing run of the job, and
otherwise runs it on an unchanged copy.

The rows below were drawn when these units were all in `rtl/`; when the
shared units moved to `rtl/common/` and the UART units to `rtl/uart/`, each
row kept its line and took the file's new path and the line's new number;
rows whose line moved or was reformatted since (the buffer's item logic)
kept their line the same way, and rows whose line was rewritten (the glitch
filter's count step, the receiver's vote and bit-count branch) moved to the
rewritten line with the same fault. When the receiver took its deferred start
at OVERSAMPLE 8 (spec 4.3, HUNT), its rows kept their lines at their new
numbers, and m08 its rewritten line (the count follows the tick rules of
`time_state`, which is `state_q` but for a deferred start) with the same fault.

Killed: the test fails by a check, an SV assertion or its cycle watchdog. A
build error or a wall-clock time-out is not a kill and fails the target.

| id | file | line | old | new | kind | test | result |
|---|---|---|---|---|---|---|---|
| m01 | rtl/common/ot_capture_ctrl.sv | 120 | `assign firing_event = trig_event && fire_q;` | `assign firing_event = trig_event \|\| fire_q;` | control | test_capture_ctrl:default::trigger_modes_and_gating | killed |
| m02 | rtl/common/ot_capture_ctrl.sv | 100 | `assign arm_pend_d = arm_req && !arm_start && !halting;` | `assign arm_pend_d = arm_req \|\| !arm_start && !halting;` | control | test_capture_ctrl:default::arm_request | killed |
| m03 | rtl/common/ot_rec_ring.sv | 153 | `assign rd_fire = rd_en_i && (avail_o != '0);` | `assign rd_fire = rd_en_i \|\| (avail_o != '0);` | control | test_rec_ring:default::full_buffer_drop | killed |
| m04 | rtl/uart/ot_uart_rx.sv | 1154 | `assign data_done_o = data_done_q && !ts_clear_i;` | `assign data_done_o = data_done_q \|\| !ts_clear_i;` | control | test_uart_rx:os16::start_edge_against_window | killed |
| m05 | rtl/uart/ot_uart_rx.sv | 176 | `assign par_en = (cfg_i.parity == PAR_EVEN) \|\| (cfg_i.parity == PAR_ODD);` | `assign par_en = (cfg_i.parity == PAR_EVEN) && (cfg_i.parity == PAR_ODD);` | control | test_uart_rx:os16::errors_and_false_starts | killed |
| m06 | rtl/common/ot_capture_ctrl.sv | 196 | `assign flush_end = wr_idle_i && (ring_off \|\| (ring_empty_i && (stop_q \|\| !in_flight)));` | `assign flush_end = wr_idle_i \|\| (ring_off \|\| (ring_empty_i && (stop_q \|\| !in_flight)));` | control | test_capture_ctrl:default::flush_without_ring | killed |
| m07 | rtl/uart/ot_trig_match.sv | 103 | `len_match[len] = len_match[len] && cand_valid[len-1-i] &&` | `len_match[len] = len_match[len] \|\| cand_valid[len-1-i] &&` | control | test_trig_match:default::test_overlap | killed |
| m08 | rtl/uart/ot_uart_rx.sv | 766 | `assign tick_last = (time_state == RX_START) ? tick_half_last : tick_bit_last;` | `assign tick_last = (time_state != RX_START) ? tick_half_last : tick_bit_last;` | control | test_uart_rx:os16::start_edge_against_window | killed |
| m09 | rtl/common/ot_axi_writer.sv | 283 | `assign w_fire = req_q.w_valid && axi_rsp_i.w_ready;` | `assign w_fire = req_q.w_valid \|\| axi_rsp_i.w_ready;` | control | test_axi_writer:default::test_full_bursts_and_flush | killed |
| m10 | rtl/uart/ot_uart_rx.sv | 813 | `end else if (tick_last && last_bit) begin` | `end else if (tick_last \|\| last_bit) begin` | control | test_uart_rx:os16::start_edge_against_window | killed |
| m11 | rtl/uart/ot_glitch_filter.sv | 75 | `cnt_step = (cnt_decided == CntMin) ? CntMin : cnt_decided - 2'd1;` | `cnt_step = (cnt_decided != CntMin) ? CntMin : cnt_decided - 2'd1;` | control | test_glitch_filter:default::isolated_pulses | killed |
| m12 | rtl/common/ot_capture_ctrl.sv | 328 | `assign fire_o       = fire_q && capture;` | `assign fire_o       = fire_q \|\| capture;` | control | test_capture_ctrl:default::trigger_modes_and_gating | killed |
| m13 | rtl/uart/ot_uart_rx.sv | 746 | `assign last_bit = (bit_idx_q == last_bit_idx);` | `assign last_bit = (bit_idx_q != last_bit_idx);` | control | test_uart_rx:os16::start_edge_against_window | killed |
| m14 | rtl/uart/ot_uart_rx.sv | 450 | `assign vote_major = (vote_ones >= VoteMajority);` | `assign vote_major = (vote_ones > VoteMajority);` | control | test_uart_rx:os8::false_start_then_real_start | killed |
| m15 | rtl/common/ot_capture_ctrl.sv | 232 | `if (!arm_i) begin` | `if (arm_i) begin` | control | test_capture_ctrl:default::arm_request | killed |
| m16 | rtl/common/ot_capture_ctrl.sv | 135 | `evt_left_d = evt_left_q - 1'b1;` | `evt_left_d = evt_left_q + 1'b1;` | data | test_capture_ctrl:default::nth_event | killed |
| m17 | rtl/uart/ot_rec_pack.sv | 56 | `grant_any       = 1'b1;` | `grant_any       = 1'b0;` | data | test_rec_pack:default::round_robin_all_requesting | killed |
| m18 | rtl/common/ot_axi_writer.sv | 306 | `req_d.aw.lock  = 1'b0;` | `req_d.aw.lock  = 1'b1;` | data | test_axi_writer:default::test_full_bursts_and_flush | killed |
| m19 | rtl/common/ot_axi_writer.sv | 273 | `fresh_d = 1'b1;` | `fresh_d = 1'b0;` | data | test_axi_writer:default::test_full_bursts_and_flush | killed |
| m20 | rtl/common/ot_rec_ring.sv | 169 | `drop_cnt_d = drop_cnt_q + 1'b1;` | `drop_cnt_d = drop_cnt_q - 1'b1;` | data | test_rec_ring:default::full_buffer_drop | killed |
| m21 | rtl/uart/ot_uart_rx.sv | 779 | `tcnt_d = '0;` | `tcnt_d = '1;` | data | test_uart_rx:os16::start_edge_against_window | killed |
| m22 | rtl/uart/ot_tick_gen.sv | 25 | `assign {carry_d, acc_d} = {1'b0, acc_q} + {1'b0, baud_inc_i};` | `assign {carry_d, acc_d} = {1'b0, acc_q} - {1'b0, baud_inc_i};` | data | test_tick_gen:default::top_rate_and_consecutive_ticks | killed |
| m23 | rtl/uart/ot_trig_match.sv | 126 | `pat_match_q <= 1'b0;` | `pat_match_q <= 1'b1;` | data | test_trig_match:default::test_overlap | killed |
| m24 | rtl/uart/ot_trig_match.sv | 74 | `hist_valid_q <= {hist_valid_q[HistDepth-2:0], 1'b1};` | `hist_valid_q <= {hist_valid_q[HistDepth-2:0], 1'b0};` | data | test_trig_match:default::test_reset_clears_history | killed |
| m25 | rtl/uart/ot_uart_rx.sv | 1112 | `frame_stale_q <= 1'b1;` | `frame_stale_q <= 1'b0;` | data | test_uart_rx:os16::clear_in_data_done_cycle | killed |
| m26 | rtl/common/ot_axi_writer.sv | 357 | `rd_fifo_cnt_d = rd_fifo_cnt_q - 1'b1;` | `rd_fifo_cnt_d = rd_fifo_cnt_q + 1'b1;` | data | test_axi_writer:default::test_full_bursts_and_flush | killed |
| m27 | rtl/common/ot_axi_writer.sv | 275 | `fresh_d = 1'b0;` | `fresh_d = 1'b1;` | data | test_axi_writer:default::test_full_bursts_and_flush | killed |
| m28 | rtl/common/ot_axi_writer.sv | 468 | `w_done_d = w_done_d - 1'b1;` | `w_done_d = w_done_d + 1'b1;` | data | test_axi_writer:default::test_full_bursts_and_flush | killed |
| m29 | rtl/uart/ot_uart_rx.sv | 1138 | `frame_valid_q <= 1'b1;` | `frame_valid_q <= 1'b0;` | data | test_uart_rx:os16::start_edge_against_window | killed |
| m30 | rtl/uart/ot_uart_rx.sv | 930 | `par_err_d = ones_odd_q ^ samp_val ^ par_odd;` | `par_err_d = ones_odd_q \| samp_val ^ par_odd;` | data | test_uart_rx:os16::errors_and_false_starts | killed |

## Waivers

At most two survivors may be waived, each with its reason, as `- mNN: reason`.

## Equivalent

Survivors proved equivalent to the original unit by eqy (run by `make
mutants`), as `- mNN: reason`.
