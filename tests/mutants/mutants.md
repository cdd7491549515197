# Mutants: deliberate test bugs

These are deliberate test bugs: one-line faults planted in a copy of the RTL
to check that the tests notice them. None of them is ever applied to the
work tree or the product. `make mutants` applies each row to its own copy of
the repository and runs the named test there; `make mutants-draw` draws the
lines again from the seed below on the RTL as it stands and rewrites this
table (results are cleared; run `make mutants` again).

Draw: candidate lines are the synthesizable lines of `rtl/*.sv` except the
package (inside `always` blocks and `assign` statements, outside the
assertion sections and the reset branches, no loop headers: reset values are
the reset tests' and the netlist X check's). A line with a boolean or
compare operator is a *control* line (its first such operator is flipped);
any other line with an arithmetic operator or constant is a *data* line (the
first is changed). Each list is shuffled once with
`shuf --random-source=FILE` and the first 15 of each are taken. FILE
is 64 KiB: the SHA-256 digests of `"odeon-trig-mutants-1 i"` for i = 0..2047,
concatenated (seed `odeon-trig-mutants-1`); the same bytes come from

    for i in $(seq 0 2047); do printf '%s %d' odeon-trig-mutants-1 $i | sha256sum | cut -c1-64; done | xxd -r -p > FILE

Killed: the test fails by a check, an SV assertion or its cycle watchdog. A
build error or a wall-clock time-out is not a kill and fails the target.

| id | file | line | old | new | kind | test | result |
|---|---|---|---|---|---|---|---|
| m01 | rtl/ot_glitch_filter.sv | 30 | `cnt_d = (cnt_q == CntMin) ? CntMin : cnt_q - 2'd1;` | `cnt_d = (cnt_q != CntMin) ? CntMin : cnt_q - 2'd1;` | control | test_glitch_filter:default | killed |
| m02 | rtl/ot_uart_rx.sv | 115 | `assign par_odd = (cfg_i.parity == PAR_ODD);` | `assign par_odd = (cfg_i.parity != PAR_ODD);` | control | test_uart_rx:os16 | killed |
| m03 | rtl/ot_rec_pack.sv | 54 | `cand_idx = (cand_idx == LastIdx) ? '0 : cand_idx + 1'b1;` | `cand_idx = (cand_idx != LastIdx) ? '0 : cand_idx + 1'b1;` | control | test_rec_pack:default | killed |
| m04 | rtl/ot_axi_writer.sv | 203 | `assign b_fire = req_q.b_ready && axi_rsp_i.b_valid;` | `assign b_fire = req_q.b_ready \|\| axi_rsp_i.b_valid;` | control | test_axi_writer:default | killed |
| m05 | rtl/ot_capture_ctrl.sv | 188 | `assign drain_o     = (state_q == CAP_TRIGGERED) \|\| (state_q == CAP_FLUSH);` | `assign drain_o     = (state_q == CAP_TRIGGERED) && (state_q == CAP_FLUSH);` | control | test_capture_ctrl:default | killed |
| m06 | rtl/ot_axi_writer.sv | 263 | `assign rd_en = rd_room && rd_more;` | `assign rd_en = rd_room \|\| rd_more;` | control | test_axi_writer:default | killed |
| m07 | rtl/ot_rec_ring.sv | 116 | `ovf_d      = ovf_q \|\| drop;` | `ovf_d      = ovf_q && drop;` | control | test_rec_ring:default | killed |
| m08 | rtl/ot_uart_rx.sv | 270 | `data_done_q <= bit_sample && last_bit && !drop_frame;` | `data_done_q <= bit_sample \|\| last_bit && !drop_frame;` | control | test_uart_rx:os16 | killed |
| m09 | rtl/ot_axi_writer.sv | 325 | `rd_last_d = rd_fifo_q[0] == LenW'(1);` | `rd_last_d = rd_fifo_q[0] != LenW'(1);` | control | test_axi_writer:default | killed |
| m10 | rtl/ot_rec_pack.sv | 49 | `if (!grant_any && frame_valid_i[cand_idx]) begin` | `if (!grant_any \|\| frame_valid_i[cand_idx]) begin` | control | test_rec_pack:default | killed |
| m11 | rtl/ot_capture_ctrl.sv | 83 | `if (glb_cfg_q.trig_mode == TRIG_PULSE) begin` | `if (glb_cfg_q.trig_mode != TRIG_PULSE) begin` | control | test_capture_ctrl:default | killed |
| m12 | rtl/ot_glitch_filter.sv | 28 | `cnt_d = (cnt_q == CntMax) ? CntMax : cnt_q + 2'd1;` | `cnt_d = (cnt_q != CntMax) ? CntMax : cnt_q + 2'd1;` | control | test_glitch_filter:default | killed |
| m13 | rtl/ot_uart_rx.sv | 283 | `assign brk_o = strobe_o && brk_now;` | `assign brk_o = strobe_o \|\| brk_now;` | control | test_uart_rx:os16 | killed |
| m14 | rtl/ot_axi_writer.sv | 398 | `if (start_i \|\| fresh_q) begin` | `if (start_i && fresh_q) begin` | control | test_axi_writer:default | killed |
| m15 | rtl/ot_axi_writer.sv | 320 | `if (rd_left_q != '0) begin` | `if (rd_left_q == '0) begin` | control | test_axi_writer:default | killed |
| m16 | rtl/ot_rec_ring.sv | 80 | `wr_en          = 1'b0;` | `wr_en          = 1'b1;` | data | test_rec_ring:default | killed |
| m17 | rtl/ot_uart_rx.sv | 368 | `edge_stale_q <= 1'b1;` | `edge_stale_q <= 1'b0;` | data | test_uart_rx:os16 | killed |
| m18 | rtl/ot_uart_rx.sv | 402 | `frame_valid_q <= 1'b0;` | `frame_valid_q <= 1'b1;` | data | test_uart_rx:os16 | killed |
| m19 | rtl/ot_glitch_filter.sv | 35 | `line_d = 1'b0;` | `line_d = 1'b1;` | data | test_glitch_filter:default | killed |
| m20 | rtl/ot_uart_rx.sv | 139 | `tcnt_d = '0;` | `tcnt_d = '1;` | data | test_uart_rx:os16 | killed |
| m21 | rtl/ot_axi_writer.sv | 402 | `bus_err_d = 1'b0;` | `bus_err_d = 1'b1;` | data | test_axi_writer:default | killed |
| m22 | rtl/ot_rec_ring.sv | 119 | `drop_cnt_d = drop_cnt_q + 1'b1;` | `drop_cnt_d = drop_cnt_q - 1'b1;` | data | test_rec_ring:default | killed |
| m23 | rtl/ot_axi_writer.sv | 309 | `req_d.b_ready = 1'b1;` | `req_d.b_ready = 1'b0;` | data | test_axi_writer:default | killed |
| m24 | rtl/ot_uart_rx.sv | 113 | `assign last_bit_idx = cfg_i.data_bits - BitIdxW'(1);` | `assign last_bit_idx = cfg_i.data_bits + BitIdxW'(1);` | data | test_uart_rx:os16 | killed |
| m25 | rtl/ot_uart_rx.sv | 251 | `par_err_d = ones_odd_q ^ line_i ^ par_odd;` | `par_err_d = ones_odd_q \| line_i ^ par_odd;` | data | test_uart_rx:os16 | killed |
| m26 | rtl/ot_axi_writer.sv | 345 | `unread_d = unread_d + PTR_W'(issue_len);` | `unread_d = unread_d - PTR_W'(issue_len);` | data | test_axi_writer:default | killed |
| m27 | rtl/ot_uart_rx.sv | 236 | `any_one_d  = 1'b0;` | `any_one_d  = 1'b1;` | data | test_uart_rx:os16 | killed |
| m28 | rtl/ot_capture_ctrl.sv | 148 | `ts_q <= '0;` | `ts_q <= '1;` | data | test_capture_ctrl:default | killed |
| m29 | rtl/ot_rec_pack.sv | 45 | `grant_idx = '0;` | `grant_idx = '1;` | data | test_rec_pack:default | survived |
| m30 | rtl/ot_rec_ring.sv | 122 | `drop_cnt_d = '0;` | `drop_cnt_d = '1;` | data | test_rec_ring:default | killed |

## Waivers

At most two survivors may be waived, each with its reason, as `- mNN: reason`.

- m29: equivalent by inspection, not proved: `grant_idx` keeps its default only in a cycle without a grant, and it reaches state only through `grant_frame` and `rec_d`, which the record register loads and `push_q` reports only when `grant_any` is set, when `grant_idx` is the granted channel; so no output of `ot_rec_pack` can differ.

## Equivalent

Survivors proved equivalent to the original unit by eqy (run by `make
mutants`), as `- mNN: reason`.
