# Mutants of odeon-spi: deliberate test bugs

These are deliberate test bugs: one-line faults planted in a copy of the RTL
to check that the tests notice them. None of them is ever applied to the
work tree or the product. `make mutants` applies each row to its own copy of
the repository and runs the named test there; `make mutants-draw
BLOCK=spi` draws the lines again from the seed below on the RTL as it
stands and rewrites this table (results are cleared; run `make mutants`
again).

Draw: candidate lines are the synthesizable lines of `rtl/spi/*.sv`
except the packages (inside `always` blocks and `assign` statements, outside the
assertion sections and the reset branches, no loop headers: reset values are
the reset tests' and the netlist X check's). A line with a boolean or
compare operator is a *control* line (its first such operator is flipped);
any other line with an arithmetic operator or constant is a *data* line (the
first is changed). Each list is shuffled once with
`shuf --random-source=FILE` and the first 15 of each are taken. FILE
is 64 KiB: the SHA-256 digests of `"odeon-spi-mutants-1 i"` for i = 0..2047,
concatenated (seed `odeon-spi-mutants-1`); the same bytes come from

    for i in $(seq 0 2047); do printf '%s %d' odeon-spi-mutants-1 $i | sha256sum | cut -c1-64; done | xxd -r -p > FILE

Test: the unit's own test, narrowed after the draw to the case or cases that
catch the fault (`test:variant::case`), so that the run stays short; a fault
drawn again keeps its test. Every test of the column must also pass
without the fault: in the last `make test` if it ran on this very tree,
else on an unchanged copy.

Killed: the test fails by a check, an SV assertion or its cycle watchdog. A
build error or a wall-clock time-out is not a kill and fails the target.

| id | file | line | old | new | kind | test | result |
|---|---|---|---|---|---|---|---|
| m01 | rtl/spi/os_cfg_shadow.sv | 52 | `pend_q <= apply_i \|\| (pend_q && !adopt);` | `pend_q <= apply_i \|\| (pend_q \|\| !adopt);` | control | test_spi_cfg_shadow:default::test_apply_adopt | killed |
| m02 | rtl/spi/os_cfg_shadow.sv | 35 | `assign change           = adopt && !same;` | `assign change           = adopt \|\| !same;` | control | test_spi_cfg_shadow:default::test_apply_adopt | killed |
| m03 | rtl/spi/os_trig_match.sv | 49 | `PatLenW'(2): seq_match = prog_q[0] && elem_match[1];` | `PatLenW'(2): seq_match = prog_q[0] \|\| elem_match[1];` | control | test_spi_trig_match:default::test_pattern_lengths | killed |
| m04 | rtl/spi/os_trig_match.sv | 56 | `assign pat_hit  = full_i && seq_match;` | `assign pat_hit  = full_i \|\| seq_match;` | control | test_spi_trig_match:default::test_partial_trigger | killed |
| m05 | rtl/spi/os_decoder.sv | 164 | `assign word_stale = first_bit ? window : (stale_q \|\| arm_start_i);` | `assign word_stale = first_bit ? window : (stale_q && arm_start_i);` | control | test_spi_decoder:default::test_decoder_arm_window | killed |
| m06 | rtl/spi/os_decoder.sv | 120 | `assign full = bit_in && (bit_cnt_q == last_idx);` | `assign full = bit_in \|\| (bit_cnt_q == last_idx);` | control | test_spi_decoder:default::test_decoder_modes_widths | killed |
| m07 | rtl/spi/os_decoder.sv | 113 | `assign start = cfg_i.enable && (state_q == DEC_IDLE) && act && !act_prev;` | `assign start = cfg_i.enable \|\| (state_q == DEC_IDLE) && act && !act_prev;` | control | test_spi_decoder:default::test_decoder_cs_active_at_enable | killed |
| m08 | rtl/spi/os_rec_pack.sv | 108 | `assign inflight_o  = capt_q && push;` | `assign inflight_o  = capt_q \|\| push;` | control | test_spi_rec_pack:default::test_capture_inflight | killed |
| m09 | rtl/spi/os_rec_pack.sv | 59 | `assign miso_follows = todo_q[TodoMosi] && todo_q[TodoMiso];` | `assign miso_follows = todo_q[TodoMosi] \|\| todo_q[TodoMiso];` | control | test_spi_rec_pack:default::test_rec_lines | killed |
| m10 | rtl/spi/os_rec_pack.sv | 94 | `rec.trigger   = word_q.trigger && first_q;` | `rec.trigger   = word_q.trigger \|\| first_q;` | control | test_spi_rec_pack:default::test_layout | killed |
| m11 | rtl/spi/os_trig_match.sv | 81 | `assign hit_o     = (pat_hit \|\| nth_hit \|\| part_hit) && !stale_i;` | `assign hit_o     = (pat_hit \|\| nth_hit \|\| part_hit) \|\| !stale_i;` | control | test_spi_trig_match:default::test_overlap | killed |
| m12 | rtl/spi/os_decoder.sv | 163 | `assign window     = arm_start_i \|\| (since_arm_q < ts_corr);` | `assign window     = arm_start_i && (since_arm_q < ts_corr);` | control | test_spi_decoder:default::test_decoder_arm_window | killed |
| m13 | rtl/spi/os_cfg_shadow.sv | 34 | `assign adopt            = pend_q && (idle_i \|\| same);` | `assign adopt            = pend_q \|\| (idle_i \|\| same);` | control | test_spi_cfg_shadow:default::test_apply_adopt | killed |
| m14 | rtl/spi/os_trig_match.sv | 57 | `assign nth_hit  = full_i && (cfg_i.trig_word_n != '0) && (wnum_i == cfg_i.trig_word_n - 1'b1);` | `assign nth_hit  = full_i \|\| (cfg_i.trig_word_n != '0) && (wnum_i == cfg_i.trig_word_n - 1'b1);` | control | test_spi_trig_match:default::test_nth_word | killed |
| m15 | rtl/spi/os_decoder.sv | 118 | `assign bit_in = in_xfer && samp;` | `assign bit_in = in_xfer \|\| samp;` | control | test_spi_decoder:default::test_decoder_modes_widths | killed |
| m16 | rtl/spi/os_line_filter.sv | 38 | `cnt_d = cnt_q + 1'b1;` | `cnt_d = cnt_q - 1'b1;` | data | test_spi_line_filter:default::test_line_filter | killed |
| m17 | rtl/spi/os_decoder.sv | 244 | `assign count_o      = full ? last_idx : bit_cnt_q - 1'b1;` | `assign count_o      = full ? last_idx : bit_cnt_q + 1'b1;` | data | test_spi_decoder:default::test_decoder_modes_widths | killed |
| m18 | rtl/spi/os_decoder.sv | 235 | `assign idx_o        = cfg_i.lsb_first ? bit_cnt_q : last_idx - bit_cnt_q;` | `assign idx_o        = cfg_i.lsb_first ? bit_cnt_q : last_idx + bit_cnt_q;` | data | test_spi_decoder:default::test_decoder_modes_widths | killed |
| m19 | rtl/spi/os_decoder.sv | 197 | `stray_cnt_d = '0;` | `stray_cnt_d = '1;` | data | test_spi_decoder:default::test_decoder_arm_window | killed |
| m20 | rtl/spi/odeon_spi.sv | 240 | `word         = '0;` | `word         = '1;` | data | test_spi_capture:default::test_capture_path | equivalent (eqy) |
| m21 | rtl/spi/os_rec_pack.sv | 66 | `first_d = 1'b1;` | `first_d = 1'b0;` | data | test_spi_rec_pack:default::test_layout | killed |
| m22 | rtl/spi/os_decoder.sv | 143 | `bit_cnt_d = bit_cnt_q + 1'b1;` | `bit_cnt_d = bit_cnt_q - 1'b1;` | data | test_spi_decoder:default::test_decoder_modes_widths | killed |
| m23 | rtl/spi/os_decoder.sv | 179 | `stale_d = 1'b0;` | `stale_d = 1'b1;` | data | test_spi_decoder:default::test_decoder_modes_widths | killed |
| m24 | rtl/spi/os_decoder.sv | 101 | `assign ts_corr = SyncLatency + WinW'(len_least);` | `assign ts_corr = SyncLatency - WinW'(len_least);` | data | test_spi_decoder:default::test_decoder_timestamp | killed |
| m25 | rtl/spi/os_decoder.sv | 94 | `assign last_idx = IdxW'(cfg_i.width - 1'b1);` | `assign last_idx = IdxW'(cfg_i.width + 1'b1);` | data | test_spi_decoder:default::test_decoder_modes_widths | killed |
| m26 | rtl/spi/os_decoder.sv | 169 | `since_arm_d = '0;` | `since_arm_d = '1;` | data | test_spi_decoder:default::test_decoder_arm_window | killed |
| m27 | rtl/spi/os_decoder.sv | 150 | `wnum_d = '0;` | `wnum_d = '1;` | data | test_spi_decoder:default::test_decoder_modes_widths | killed |
| m28 | rtl/spi/os_trig_match.sv | 63 | `prog_d = '0;` | `prog_d = '1;` | data | test_spi_trig_match:default::test_history_clear | killed |
| m29 | rtl/spi/os_decoder.sv | 184 | `ts_word_d = ts_i - TsW'(ts_corr);` | `ts_word_d = ts_i + TsW'(ts_corr);` | data | test_spi_decoder:default::test_decoder_timestamp | killed |
| m30 | rtl/spi/os_line_filter.sv | 31 | `cnt_d = '0;` | `cnt_d = '1;` | data | test_spi_line_filter:default::test_line_filter | killed |

## Waivers

At most two survivors may be waived, each with its reason, as `- mNN: reason`.

## Equivalent

Survivors proved equivalent to the original unit by eqy (run by `make
mutants`), as `- mNN: reason`.

- m20: the default `'0` of the word struct is overwritten in the same block by all eight of its fields (ts, mosi, miso, count, partial, sof, stray, trigger), so no bit of the default reaches a flop or output.
