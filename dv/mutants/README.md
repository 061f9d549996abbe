# Planted faults

`mutants.tsv` lists deliberate test bugs: one-line faults planted in the RTL to show that the unit
tests catch them. They are never switches in the design. `run.sh` applies each one to a copy of the tree
under the build folder and runs the test named in its row there. A mutant is killed when that test
fails by a check, an assertion or its cycle watchdog. A build error or a wall-clock time-out is not a
kill. Mutants run one per core, those of the slowest tests first, and each copy keeps only its logs.
The result line of a mutant gives its time.

When `ccache` is installed, the builds share a compiler cache under the output folder, and Verilator
writes one object per C++ file (`OUTPUT_GROUPS=0`). Every test of the table is first built once
unmutated, so a mutant build compiles only the one or two files that its line changes. A
`tb_decode_lane` mutant then builds in about 9 s instead of 90 s. A test that fails to build
unmutated is named, and its mutants then count as build errors.

`draw.sh` draws the lines with `shuf` from a fixed seed, half from control lines and half from the
rest, and gives each line the first operator of its fixed list that applies. Rows are added by later
draws and leave the table only when they no longer build or their line is gone. Only the units listed in
`enabled_units.txt`, whose own tests pass, run in CI. Survivors are either given a new test or waived
in `waivers.txt` with a reason, at most two in all.

Row 38 was not drawn. Its line is the ingress's basis-taken pulse, chosen so that the prepared start
has a planted fault, and it takes the first operator of the list as a drawn line would. Its test is the
unit bench `tb_front`, which checks that a prepared start on each patch pulses for that patch alone in
cycle L of its reference, and that a start after a gap does not pulse. The mutant pulses for the three
other patches and fails that check, so no mutant builds the top testbench.

| Draw | Units | Rows | Seed |
| --- | --- | --- | --- |
| 1 | ingress 5, window 6, host 5, frame 3, power 2 | 1 to 21 | unit name |
| 2 | lane 9 | 22 to 30 | unit name |
| 3 | lane 1, replacing row 24, which did not build | 31 | lane-redraw |
| 4 | predecoder 4 | 32 to 35 | predecoder |
| 5 | power 1, replacing row 21, whose line the budget rewrite removed | 36 | power-redraw |
| 6 | window 1, replacing row 8, whose line went with the queued count | 37 | window-redraw |
| 7 | ingress 1, placed on the prepared start, not drawn | 38 | none |
