# Mutation operators

Each mutant is one textual change to one RTL line, recorded in `mutants.tsv` and applied only to a copy of the tree under `build/mutants/<id>`. The operator list below is fixed. `draw.py` picks one operator among those that apply to a drawn line, and one occurrence within the line, with a generator seeded from the draw seed and the line's location.

| Operator | Change | Applies to |
| --- | --- | --- |
| cond-invert | `if (c)` becomes `if (!(c))` | `if` and `else if` conditions in procedures, except the reset test |
| eq-ne | `==` and `!=` are swapped | any expression |
| relational | `<` and `<=` are swapped, and likewise `>` and `>=` | any expression except the assignment operator |
| add-sub | binary `+` and `-` are swapped | expressions outside index and part selects |
| and-or | `&&` and `\|\|`, or `&` and `\|`, are swapped | any expression |
| const-flip | `1'b1`, `'1` become `1'b0`, `'0`, and the reverse | any expression |
| term-drop | one operand of a top-level `&&`, `\|\|`, `&` or `\|` chain is removed | conditions, right-hand sides and port connections without a top-level `?:` |
| reset-stuck | the right-hand side is replaced by the target's reset value | assignments in `always_ff` outside the reset branch, to targets that the reset branch assigns |
| off-by-one | a numeric literal is incremented, or decremented where the increment overflows its width | expressions outside index and part selects, one-bit literals excluded |

## Line selection

The lines of a unit are the `.sv` files named in `rtl/<unit>/<unit>.f`. A line is a candidate when at least one operator applies to it. Blank lines, comments, declarations, module headers, parameter overrides, `for` headers, `begin` and `end` lines and generate conditions are never drawn.

A candidate is a control line when it sits inside an `always_ff` or `always_comb` block (state and register updates, conditions, next-state logic). Every other candidate is a data line (continuous assignments, instance port connections, function bodies). Half of a draw comes from each class, rounded toward control. Where a class runs out, the other class makes up the difference.

Lines are drawn with `shuf -n` over the sorted candidate list of each class. The `--random-source` file is 1 MiB of SHAKE-256 output from the seed, so the same seed, table and RTL give the same draw. Lines already in the table are not drawn again.

## Table

`mutants.tsv` is tab-separated. A draw only appends rows. A row is removed by hand only when its mutant does not build or its line no longer exists, and a line exists as long as some line of the unit still does its job.

When the RTL around a row changes, the row follows its line and keeps its fault. A moved line or a renamed file changes only `file` and `line`. A rewritten line changes `file`, `line` and `old` to the line that now does the job, and `new` to that line with the same change in behaviour, which can take more than the operator's one edit (m015). The `operator` and `class` columns keep the values of the draw. A row dropped against this rule is added back with its first id and its original fault.

Draws made on separate branches can use the same ids. At the merge, the rows already on the integration branch keep their ids, and the others take the next free ids with their faults unchanged.

| Column | Content |
| --- | --- |
| id | `m` and a three-digit number, in the order the rows reached the integration branch |
| unit | RTL folder under `rtl/` |
| file, line | location in the unmutated tree |
| old, new | the whole line before and after the change, leading and trailing space removed |
| operator | name from the list above |
| class | `control` or `data` |
| test | pytest node id run against the mutant |
| ci | `yes` once the unit's own tests pass in CI, otherwise `no` |
| waiver | `-`, or the reason a surviving mutant is accepted |

## Results

`make mutants` runs every row with `ci` set to `yes`, with a time limit per row (`MUTANT_TIMEOUT`, 900 s by default, wall clock). The row's test is run with `pytest -x` in the copy. A row whose waiver begins with `equivalent by eqy: make mutants-prove` also has that proof run again, from the settings written in the waiver (`ID`, `HARNESS`, `NOMATCH`, `MERGE`, `DEPTH`), under the same time limit and with two eqy jobs. The proofs start first. The outcomes give the row's result as follows.

| Result | Meaning | Target |
| --- | --- | --- |
| killed | the test failed, by a check, an assertion or the cycle watchdog | passes |
| survived | the test passed and the row has no waiver | fails |
| proved equivalent | the test passed and the proof named in the waiver passed again | passes |
| not proved | the row's proof failed, timed out or could not run | fails |
| killed though proved | the test failed although the row is proved, so the proof or its harness is wrong | fails |
| waiver rejected | the proof command in the waiver does not parse, sets an unknown or repeated setting, names another row, or names a missing harness | fails |
| waived | the test passed and the row has any other waiver | passes |
| build error | a simulator build failed | fails |
| timeout | the time limit expired | fails |
| line gone, file gone | the line no longer matches `old`, or the file is missing | fails |
| pytest exit N | the test was not found or pytest stopped abnormally | fails |
| error | the runner itself failed on the row | fails |

A proof passes only when eqy exits with 0 and its log reports the designs proved equivalent. The last line of the run counts the rows of the table, the rows run and each result, and the rows waived on an argument against the limit. A rejected waiver or more than two such waivers fail the run whichever rows are run, and `run.py --check`, which `make lint` calls, checks that every row finds its line and every proof command parses.

A survivor is answered by a new test or by an equivalence proof with eqy (`make mutants-prove`). A proved row records the proof command in its waiver column and does not count as a waiver. At most two other rows may carry a waiver, each with its reason.
