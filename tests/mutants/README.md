# Mutants

`mutants.tsv` lists 30 deliberate test bugs: one-line RTL faults that measure whether the
tests catch real faults. Each is planted only in a copy of the tree under
`build/mutants/<id>/`, never in `rtl/`. `make mutants` runs them all in parallel,
`make mutant-<id>` runs one (`MUTANT_TIMEOUT`, default 840 s, bounds each copy's build and
run). A mutant is killed only when its test ran to a failure: a `FAIL` line, an assertion
error or the bench's cycle watchdog. A build failure or a wall-clock time-out is an error,
which fails the target, and so does a survivor that the table does not waive.

## How the lines were drawn

Candidates are the statement lines of `rtl/*.v` that carry logic: assignments, conditions,
case items and port connections with an operator, but not declarations, comments, headers,
instance headers, the elaboration checks or the unused-bit sinks. The list was made with
this command (846 lines) and shuffled once with seed 20261218:

```sh
awk 'FNR == 1 { skip = 0 } { t = $0; sub(/\/\/.*/, "", t); gsub(/^[ \t]+|[ \t]+$/, "", t); c = t; gsub(/\[[^]]*\]/, "", c) }
  skip { if (t ~ /;$/) skip = 0; next }
  t ~ /unused|illegal|gen_bad/ { if (t !~ /;$/) skip = 1; next }
  t ~ /^(end ?)?(else ?)?(begin)?$/ || t ~ /^(module|endmodule|input|output|parameter|localparam|reg|integer|`|generate|endgenerate|endcase|function|endfunction|always|\)|\}|\/\*)/ { next }
  (t ~ /^wire/ && t !~ /=/) || (t ~ /^\./ && c !~ /[-+&|~^?]/) || t ~ /^[A-Za-z_0-9]+ (#\(|u_)/ { next }
  { print FILENAME ":" FNR }' rtl/*.v | shuf --random-source=<(yes 20261218)
```

The shuffled list was taken from the top. A line was kept while its file had fewer than four
mutants and its class fewer than 15, until 15 control and 15 datapath lines were in; the cap
spreads the draw over all seven units (apb_regs alone holds a third of the candidates), and
the last two places fell to `sync_2ff`. Control lines are valid, enable, state, command,
flag, handshake, counter, pointer and index logic and every condition; datapath lines carry
sample, arithmetic, accumulator, configuration and read-data values. Each line got one
plausible fault (wrong operand, wrong bit range, off-by-one constant, wrong reset value,
dropped term) and the fastest unit test that should catch it.

## Result

| result                   | mutants                                                     |
|--------------------------|-------------------------------------------------------------|
| killed by an existing test | m01-m12, m14-m17, m19-m28 (26)                            |
| killed by a new test     | m29, m30 by `sync_2ff_unit` (tests/unit/sync_2ff)           |
| waived, equivalent       | m18 (peak `next_pending` reset value), m13 (meas_ctrl `rec_seen` clear) |

Expected summary: 28 killed, 2 survived (2 waived), 0 errors; the figure of the last full run
is in the README. m18 changes a flop's value at reset that no output can see; m13 keeps a
flag that is overwritten before any read; their reasons are in the table. m30, equivalent at the top, is killed by `sync_2ff_unit`, which
checks the synchronizer's output during reset and for the two clocks after its release.
