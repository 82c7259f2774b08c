# Top-level testbench

The top-level testbench drives `dof_top` through its flat ports only. An AXI4 memory model
answers the manager port, a register driver works the AXI4-Lite port, and a scenario player
executes one case folder written by the case generator (`dv/model/gen_cases.py`). Two bound
checkers watch every port rule of the specification. Every test starts from random initial
state with assertions on.

| File | Contents |
|---|---|
| `dof_tb.sv` | Top module `dof_tb`: clock, reset, the design, the scenario player, the watchdog and the design probes |
| `dof_tb_axi_mem.sv` | AXI4 memory model |
| `dof_tb_axil_drv.sv` | AXI4-Lite register driver |
| `dof_tb_bind.sv` | Binds `dof_axi_chk` and `dof_axil_chk` (in `rtl/chk`) to `dof_top` |
| `dof_tb_dpi.cpp` | Reads the simulator's error count, so failed assertions reach the summary |
| `dof_tb.f` | Testbench sources, compiled after the design's own file lists |
| `run_cases.sh` | Builds the simulator once and runs case folders in parallel |
| `test.mk` | Hooks the cases into `make test` as the test `top`, and adds `make test-hd` and `make test-hd-slow` |
| `random.mk` | Hooks the random scenarios of `dv/model/gen_random.py` into `make test` as the test `random` |
| `known_issues.txt` | Cases that cannot pass yet, with a reason each |

## Running

You run every case the generator wrote with

```
python3 dv/model/gen_cases.py build/cases
dv/tb/run_cases.sh build/cases
```

or, with `dv/tb` in the Makefile's `TESTS`, with `make test-top`, which writes the cases of
every release up to `TOP_RELEASE` (3) except those marked slow. The register port cases of
`dv/tests/cases/register_port.json` are written by `dv/model/gen_registers.py`, which holds the
register map of the specification and models every register the cases access. The script prints one line
per case (name, PASS or FAIL, the case's own check count, wall and processor time, and its
measurements) and ends with `N passed, N failed` over the cases. The longest cases start first.
A case's processor time from an earlier run in the same log folder orders it, and a case never
run before goes by the size of its folder. A case listed in `known_issues.txt` is reported
as KNOWN with its reason and is counted neither way. `--run-known` runs those cases too and
leaves them out of the count only while every failed check is one of `TB_KNOWN_CHECKS`. A known
case that fails another check, hits the watchdog, crashes or ends without its count is counted as
failed. A case that reports `0 passed, 0 failed` counts as failed.

| Variable | Default | Meaning |
|---|---|---|
| `TB_BUILD` | `build/tb` | build folder; logs go to `logs/<case>.log` below it |
| `TB_JOBS` | number of cores | cases run at the same time; started from `make -j`, the build and every case beyond the first also take a slot of make's job server |
| `TB_SEED` | 1 | seed of the random initial state |
| `TB_WATCHDOG` | 20,000,000 | cycle limit of each case |
| `TB_DESIGN` | `-f rtl/dof_top.f -f rtl/dof_chk.f` | design sources |
| `TB_LOGS` | `TB_BUILD/logs` | folder of the case logs and verdicts; runs may share it unless they run the same case at the same time |
| `TB_STOP_ON_FAIL` | 0 | 1 starts no further case once a case of this run has failed, and the cases left out count as failed |
| `TB_RESULTS` | none | folder that receives `<case>.result` (`passed failed` checks) for `make test` |
| `TB_KNOWN` | `dv/tb/known_issues.txt` | list of known issues |
| `TB_KNOWN_CHECKS` | `PASS_CYCLES` | checks that a known case may fail and still be left out of the count |
| `TB_CASE_TIMEOUT` | 3600 | wall-clock limit of one case in seconds; a case that reaches it fails |
| `TB_COV_DATA` | none | build with line, branch and user coverage, and write each case's data to `top-<case>.dat` in this folder (set by `make test COVERAGE=1`) |
| `TB_COV_DONE` | none | file written when every case run has left its coverage data |

You run one case by hand with

```
build/tb/obj/dof_tb_sim +case=build/cases/r1_one_tile +verilator+rand+reset+2 +verilator+seed+1
```

and may add `+watchdog=<cycles>`.

## Scenario player

The player reads `scenario.txt` of the folder named by `+case` and executes it line by line.
It holds `rst_n` low for 16 cycles first. File names in `MEM` and `CHECK` lines are taken
relative to the case folder. The player and the register driver change signals on the falling
clock edge, so a line that follows `RESET` presents its access in the first cycle after reset.
Each executed line is printed with its cycle number, and every check prints PASS or FAIL.

A register write is `W <addr> <data> [<resp> [<strobe>]]`, with all four byte strobes unless a
strobe is given, and `RE <addr> <resp> [<data>]` reads an address that answers SLVERR. Three
lines present accesses without gaps, so that they meet on the port. `WRITE_AND_READ <waddr>
<wdata> <raddr> <expected>` presents a write and a read in the same cycle. `WRITE_PAIR <addr>
<data> <addr> <data> <hold>` and `READ_PAIR <addr> <expected> <addr> <expected> <hold>` present
the second access as soon as the first one is accepted, and hold the first response for `hold`
cycles after it is offered. The lines that leave part of an access behind are meant to be
followed by `RESET`, because the driver takes no further access until the response is taken.
`PUSH_ABORT <offset> <data>` writes `JOB_PUSH` and then `ABORT` with the given data, so that the
abort is accepted `offset` cycles after the push. Both writes take the same cycles from acceptance
to effect, so a job pushed to the idle block sees the abort `offset - 1` cycles after its start
cycle. The port takes one write at a time, so the smallest offset is 3. Offsets 3 to 10 apply the
abort before the legality decision and offset 11 in the decision cycle. The cases of
`dv/tests/cases/abort_offsets.json` step the offset from 3 to past the job's first read address,
which `READ_LEAD` confirms.

A `CTX_INVALIDATE` write can be placed in a chosen cycle relative to a job's completion. The
completion of a job whose last write response is held follows the release of that response by a
fixed number of cycles, which `IRQ_AFTER_RELEASE` measures up to the rise of `irq`.
`IRQ_AFTER_PUSH` pushes the staged job to the idle block and measures the cycles from the push
to `irq`. The staged job must be illegal, because an illegal job completes exactly ten cycles
after its start. The two figures give the write's acceptance cycle, on the assumption that every
register write takes the same cycles from acceptance to effect. `RELEASE_INVALIDATE <mask>
<offset> <limit>` then releases the held response and writes the mask to `CTX_INVALIDATE` so
that it takes effect `offset` cycles after the completion (0 is the completion cycle, 1 the start
cycle of the next queued job, 2 its resolution cycle). Its checks fail when the write is not
accepted in the planned cycle or `irq` does not rise in the predicted cycle, so a prediction that
misses never passes. `IRQ_ENABLE` bit 0 must be set and `IRQ_STATUS` clear before each of the
three lines. `dv/tests/cases/contexts.json` (`ctx_invalidate_timing`) holds the sequence.

`PROGRESS_WATCH <phases> <levels> <limit>` runs the staged job once per phase and reads
`PROGRESS` back to back while it runs. The port takes one read at a time, and a read takes three
cycles from one address to the next (printed as `MEASURE progress_read_period`). The first read of
a phase is accepted with the push and returns the value from before the job, and phase p starts the
following reads p cycles late. Three phases therefore read every cycle of the job between them,
provided the job runs the same way each time. The line shows that it does by hashing every
manager port handshake with its cycle after the push, and it compares the hashes, `LAST_CYCLES`
and the read latency of all phases. The values must follow the schedule of a job of `levels`
levels. Within a tile the level never rises, at one level the pass never falls, and pass 0 occurs
only at the coarsest level. The job's first tile and every later tile start at the coarsest level
with pass 0 or 1. Each value that breaks the schedule is printed with its phase, its cycle and its
cycle after the push. The line clears `IRQ_STATUS` bit 0 between phases and leaves the last
completion set. `IRQ_ENABLE` bit 0 must be set, `IRQ_STATUS` clear and the block idle before the
line. `dv/tests/cases/release3_progress.json` (`r3_progress_every_cycle`) holds the case.

Checks are counted as follows.

| Line or event | Checks |
|---|---|
| `W`, `R`, `RE` | one each (response, and read data under the mask) |
| `WRITE_AND_READ` | two: the write address, write data and read address accepted in one cycle, and both responses with the read data |
| `WRITE_PAIR`, `READ_PAIR` | two each: the responses (and read data), and the second access accepted only after the first response was taken |
| `WRITE_REPEAT <count> <addr> <data> <resp>` | one; the same write repeated, every response as given |
| `WRITE_ADDRESS_ONLY <addr>`, `WRITE_DATA_ONLY <data>` | one each; one channel of a write is accepted and no response follows within 4 cycles |
| `WRITE_UNANSWERED <addr> <data> <resp>`, `READ_UNANSWERED <addr> <resp>` | one each; the response is offered with the given code and left untaken, for a following `RESET` |
| `FIRST_ACCESS` | one; the first register address accepted after the last `RESET` was accepted in the first cycle after `rst_n` rose |
| `RESET_RESPONSES` | one; `s_axil_bresp` and `s_axil_rresp` were OKAY in every reset cycle after the first reset edge, the initial reset included |
| `IRQ <level> <limit>` | one; waits up to the limit for `irq` to reach the level |
| `BURSTS <reads> <writes>` | one; the AXI bursts accepted since the start of the run |
| `WAIT_IRQ`, `WAIT_RD_OUT`, `WAIT_WR_OUT` | one each |
| `WAIT_IDLE` | two: idle within the limit, and no AXI burst outstanding at that point |
| `CHECK` | one per line; it fails when any 8-byte record mismatches or the file holds no record |
| `CYCLES_END` | one, and prints `MEASURE <name> <cycles>` |
| `TRAFFIC_BEGIN <name>` | none, or one failed check when another span is still open |
| `TRAFFIC_END <name>` | one: the span opened by `TRAFFIC_BEGIN <name>` saw a command accepted and answered, and no burst is outstanding |
| `NOWRITE` | one, evaluated at `END` over every write of the whole run |
| `PASS_CYCLES` | one at `END` against the longest L0 pass that started after the line; it fails when no L0 pass was measured |
| `OTHER_IDS <0 or 1>` | none, and one at `END` once set to 1: some read burst and some write response carried an ID other than 0 |
| `READ_SPAN <name> <register> <slack>` | one; reads the register, which must be below the cycles since `CYCLES_BEGIN <name>` and at most the slack below them |
| `READ_MEASURE <name> <register> <limit>` | one; reads the register, prints `MEASURE <name> <value>` and fails above the limit |
| `PASSES <file>` | one at `END`: the job tag, tile, level, kind, warp bit and omega of every pass of the run, in order, against the file's lines; one more for each line it cannot read |
| `DUMP <file> <base> <rows> <row bytes> <stride>` | one; writes every 16-byte beat of the region as address, data and the mask of bytes ever written |
| `WAIT_PASS <level> <count> <limit>` | one; waits for the count-th pass start at that level |
| `WAIT_TILE_READ <tx> <ty> <limit>` | one; waits for a read command of that tile |
| `PUSH_ABORT <offset> <data>` | two: both responses OKAY, and the push's and the abort's address and data each accepted together, the abort's exactly `offset` cycles after the push's |
| `READ_LEAD <limit>` | one, and prints `MEASURE read_lead <cycles>`: a read address was presented after the last push accepted on the port, at most `limit` cycles after it |
| `ABORT_AT_PASS_START <level> <count> <tag> <limit>` | two. The line counts the passes of the level from its own start, so it must come before the job's first pass there, and each pass's index must equal its count. It measures the cycles from the report of one pass to the start of the next, which must be the same up to pass `count - 1`, and writes `ABORT` with the tag (hex) so that the abort acts that many cycles after the report of pass `count - 1`. An abort acts in the cycle after it is applied, in which `STATUS` bit 1 rises. The checks are the write accepted with address and data in the planned cycle and answered OKAY, and no pass start from that report until `irq` rises within the limit. A count below 3, a pass of another level in between, unequal gaps, a gap below 2 cycles or the limit reached fail both. `IRQ_ENABLE` must enable the aborted completion, and `IRQ_STATUS` must be clear |
| `PROGRESS_WATCH <phases> <levels> <limit>` | two per phase and two more. For each phase, the push and the first read accepted together, every response OKAY and `irq` high within the limit, and the phase's values on the schedule with at least one level change and one tile change. Then every cycle from the latest first change to the earliest last read read by some phase, with the same handshakes, `LAST_CYCLES` and read latency in every phase, and the values of all phases in cycle order on the schedule |
| `WAIT_HELD <limit>` | one: within the limit the held write response is the last transaction outstanding; the line then waits 256 cycles more |
| `IRQ_AFTER_PUSH <limit>` | one, and prints `MEASURE push_to_irq <cycles>`: `irq` low before the push, the push accepted with address and data together and answered OKAY, and `irq` high within the limit |
| `IRQ_AFTER_RELEASE <limit>` | one, and prints `MEASURE release_to_irq <cycles>`: as `WAIT_HELD`, then `irq` low before the release and high within the limit after it |
| `RELEASE_INVALIDATE <mask> <offset> <limit>` | two: the write accepted in the planned cycle and answered OKAY, and `irq` rising in the predicted cycle; one failed check instead when the two measurements have not passed |
| assertion failure | one failed check each |
| malformed line, unknown command, missing file, missing `END`, watchdog expiry | one failed check each |

The case generators write `passes.txt` and its `PASSES` line for every case in which no job is
aborted and the block is not reset. The file holds one line per pass, in the order the passes
run, for every tile of every job: the job tag in hex, the tile column and row, the level, the
kind (0 fused, 1 stored, 3 measurement), the warp bit and the omega code (0 to 3, as in
`SOLVER`). The omega is the one the model ran the pass at, which is the parameter set's code, or
0 once the divergence guard has fired on the tile. The generator also works it out from the guard
rule and the model's update sums, and stops when the two differ. A `-` leaves the omega open. It
is written for a measurement pass, which has no omega, and for every pass of a read-error tile
when the guard is on, because the specification does not fix how a row is split into bursts, and
the generators assume the split from the row's first beat at 16 beats and 4 KB. The check fails on any pass that differs, and on a
missing or extra pass.

A case passes when its last line reads `N passed, 0 failed`. A simulator error limit of
200 failed assertions stops the run without a summary, which the script reports as a failure.

Every pass is timed from its start pulse to its sink's report: the record former's last record
word on L0, the coarse flow array's last write on L1 and L2, and the residual sum of a
measurement pass. The wait between tiles is not counted. At `END` the testbench prints
`MEASURE l2_pass max`, `l1_pass max` and `l0_pass max` (longest pass of each level seen),
`measure_pass max`, `tile max` and `tile mean` (cycles from one bank hand-over to the next within
a job) and `load max` and `load mean` (cycles from a tile's first read command to the first cycle
its bank is offered). Every pass start is printed with its level, kind, index, warp bit and omega.

Every finished pass is also written as one line to `pass_times.txt` in the case folder: the job
tag, tile, level count, level, kind, pass number, omega code, start cycle and length, the
write-ready duty and read-latency limit in force, and what the write channel did during the pass
(beats, stalls, the offset of its last beat, cycles with a held response). `MEASURE l0_pass worst` names the job, tile
and pass of the longest L0 pass. `dv/model/measure_cases.py` reads the log after `make test-top`,
`make test-random` and `make test-hd`, prints every L0 pass over 27,000 cycles with its context,
and checks the limit on the L0 passes of three-level jobs run with read latency up to 200 cycles,
no held write response and write-ready of 50% or more. The other L0 passes are reported, not
checked (the README's known issues give their figures).
These are the only internal signals the testbench reads:

| Signal | Use |
|---|---|
| `dut.u_lvl.pass.start` | one-cycle pulse at the start of every pass |
| `dut.u_lvl.pass.pass` | level, kind, index, warp bit and omega of that pass |
| `dut.u_lvl.pass.sink_done` | end of an L0 pass |
| `dut.u_lvl.pass.coarse_done` | end of an L1 or L2 pass |
| `dut.u_lvl.pass.meas_valid` | end of a measurement pass |
| `dut.rd_cmd.valid`, `ready`, `data` | read commands and their tile |
| `dut.bank.valid`, `ready`, `desc` | a loaded tile offered to and taken by the solver |
| `dut.u_lvl.pass.desc` | tile of the pass, for `pass_times.txt` and `PASSES` |

## Random scenarios

`make test-random` writes two fixed sets of random scenarios into one folder and runs them on
the simulator build of `make test-top`, with their own log folder: twelve of one-level jobs (`rnd_*`) and twelve whose parameter sets draw
one to three levels (`rml_*`, written with `gen_random.py --levels 3`). Each scenario draws its
geometry, strides, solver settings, AXI timing and phases (queued jobs, aborts, read and write
errors) from its seed, and checks every record and register against the model.

Most abort phases end a long bus stall around the abort, as software does after a bus timeout.
Three stalls in four hold the write responses from the burst that writes the aborted job's first
record (`WRHOLD_FILL`), so the drain of tile 0,0 stops, and `WRRELEASE` ends them. The others hold
the read data with an `AXI` line whose `rvalid` duty is 0, and a second `AXI` line restores the
scenario's timing. A stall lasts 1,000 to 20,000 cycles. A write hold is counted from the job's
first write address, or, in a multi-level job of more than one tile, from the start of the second
tile's first L0 pass, which then waits for the held drain. The stall is released shortly before
the abort, with it or after it, and the phase's second job then runs and is checked as usual. The
stalls come from a random stream of their own, so a seed's other draws are those it made before
the stalls were added. Note that the `rvalid` duty of 0 is the scenario's lowest ready duty, so
`measure_cases.py` does not hold the check jobs of a scenario with a read stall to the pass limit.

## Measured cases

A case with a `measure` list in its JSON entry dumps the output buffers it names, and
`dv/model/measure_cases.py` compares those records after the run. `make test-top` calls it over
every case folder and records one result per measured case. Each check prints PASS or FAIL, and
each figure a `MEASURE` line.

| Measurement | Rule |
|---|---|
| `accuracy` | mean endpoint error of the RTL's records against the known motion at most 0.3 px, and mean distance to the float64 model (`dv/model/dof_float.py`) at most 0.02 px, both over the frame less an 8-pixel border |
| `robustness` | the endpoint error of the noisy job exceeds that of the clean job by at most 0.15 px |
| `records` | every record written and equal to the model |
| `containment` | against an error-free run (RTL against RTL) and against the model: every tile but the error's own is bit-identical; a read-error tile has conf 0 and `READ_ERR` on every record; a write error leaves only the records of one burst of one tile unwritten |
| `traffic` | the bytes read and the bytes written in one traffic span exactly those of the expectation from the specification; the bytes over the span's cycles at 400 MHz at most 3.96 GB/s and below 6.4 GB/s |
| `stats_word` | the model's statistics record holds the named word at the case's target value (for example the residual sum's high word or a saturated count), so the bit-for-bit compare of that record shows the rule reached |

`make test-hd` writes and runs the full-HD cases of `dv/tests/cases/full_hd.json`, which take
several minutes each: the speed and traffic targets with 70% and 50% write-ready, the traffic of
a job that reads every input (`hd_traffic_full`, 12-bit frames, mask and prior, statistics on),
and error containment for a read error, a write error and a write response timeout, each
compared with the records of `hd_speed`. It also runs the full-HD jobs with the
forward-backward check and `hd_fb_context` of `dv/tests/cases/full_hd_contexts.json`, whose
checked job takes its prior from its camera's context. It runs and counts known issues too and ends with
`test-hd: N passed, N failed`.

`make test-hd-slow` writes and runs the one-level 1080p cases `r1_1080p` and `r1_frame_1080p`.
Both are known issues, because their longest L0 pass exceeds 27,000 cycles, but the target
counts them, so it fails for as long as they miss. It lists every failed check of the two logs
and ends with `test-hd-slow: N passed, N failed`. You can run one of them alone with
`HD_SLOW_NAMES=r1_1080p`.

The traffic expectation is worked out in `dv/model/measure_cases.py` from the job's geometry,
bases and strides, following the loader's reads in the specification (Tiling). Every padded row
of a tile reads its nearest in-frame row over the in-frame columns of the window, from the three
frames and the mask, and every 2^c-th padded row reads the prior in the same way, c being the
coarsest level. Each row is rounded out to whole 16-byte beats. The writes are the in-frame core
records of every tile and the 128-byte statistics record. The check divides the job's bytes by
its span, from the first accepted address to the last response at 400 MHz. The average must be at
most 3.96 GB/s, the requirement's budget of about 3.6 GB/s with 10%, and below the port's
6.4 GB/s. The average over a 60 frames per second frame period is printed for information.

## Memory model

The memory holds 16-byte beats in an associative array, and unwritten memory reads as zero.
Reads and writes are answered in order. The `AXI` line sets the latency limits and the duty of
every channel the model drives, and `SEED` seeds its random source.

| Behaviour | Rule |
|---|---|
| Read latency | 0 to `rd_lat_max` cycles from the address to the first beat, drawn per burst |
| Write latency | 0 to `wr_lat_max` cycles from the last data beat to the response, drawn per burst |
| `arready`, `awready`, `wready` | high in a cycle with the given percentage |
| `rvalid`, `bvalid` | raised with the given percentage once a beat or response is due, then held until taken |
| Read error | every beat of a burst answered SLVERR or DECERR carries the response and random data, while a burst answered EXOKAY carries the stored data; `RDERR` names a burst by number, `RDERR_ADDR` the first burst at an address (SLVERR) and `RDERR_COVER <address> [<response> [<skip>]]` the first burst whose beats take the address after skipping the given number of such bursts (SLVERR and none by default) |
| Read error by word | a line `RDERR_WORD <address> [<response> [<reads> [<skip>]]]` in a file loaded by `MEM` fails the 16-byte word at that address in the given number of reads, in whatever burst they come (every read when the count is 0 or left out), after the given number of clean reads (none by default). Each failed beat carries the response (SLVERR by default) and random data, while the other beats of the burst carry their stored data. The word keeps its contents, so the reads after the count is used up return them, and the response OKAY clears the word. An `RDERR_WORD` line that cannot be read fails the `MEM` command |
| Write error | `WRERR` names a burst by number and `WRERR_COVER` the first burst whose beats take an address, each with its response; the data of a burst answered SLVERR or DECERR is not stored, and that of a burst answered EXOKAY is |
| Response IDs | the request's ID by default; after `OTHER_IDS 1` every burst accepted is answered with another ID, drawn per burst, until `OTHER_IDS 0` |
| Held response | `WRHOLD` stops the response queue at that burst until `WRRELEASE`; `WRHOLD_FILL <base> <rows> <row bytes> <stride>` holds the burst whose data writes the last unwritten byte of that region |
| Held channel | an `AXI` line later in the scenario applies from its own cycle, so a duty of 0 holds `arready`, `rvalid`, `awready`, `wready` or `bvalid` low until a later `AXI` line raises it. A beat or response already offered stays offered until taken |
| Reset | every outstanding transaction is dropped, contents are kept, and no output is high |

The model also meters traffic between a `TRAFFIC_BEGIN <name>` line and the matching
`TRAFFIC_END <name>`. It counts the read and write beats of the span times 16 bytes, which is
the load on the port, and apart from them the bytes that write strobes enable. The span's
cycles run from its first accepted read or write address to its last read beat with `rlast` or
write response. At `TRAFFIC_END` the testbench prints `MEASURE traffic span <name> ...` and
writes the same fields to `traffic.txt` in the case folder, which the `traffic` measurement
reads. A span that saw no command writes no line, so its measurement fails. Only one span can
be open at a time.

Bursts are numbered from the start of the scenario in the order their addresses are accepted,
and the numbering continues across `RESET`. The model counts the bursts outstanding (address
accepted, last beat or response not yet taken), which `WAIT_RD_OUT`, `WAIT_WR_OUT` and
`WAIT_IDLE` use, and reports a `wlast` that disagrees with the burst length.

## Port checkers

`dof_axi_chk` and `dof_axil_chk` bind to the flat ports of `dof_top`. Every rule that a proof
will use is written twice: as a single clocked expression (labels `f_*`), which SymbiYosys
reads, and as concurrent SVA with a message (labels `a_*`), which is left out when `FORMAL` is
defined. Both run in simulation. With `ENV_ASSUME` set, the rules on the other side of each
bus become assumptions (labels `e_*`) for formal runs, while in simulation they check the
memory model and the register driver.

| Checker | Design-side rules |
|---|---|
| `dof_axi_chk` | no valid or ready high in reset; AR, AW and W valid held until ready with a stable payload; ID 0, 16-byte aligned address, length at most 16 beats, size 4, INCR, cache 4'b0011, prot 0; no 4 KB crossing; no W beat without its address issued in the same cycle or earlier; `wlast` on exactly the last beat; at most 16 read and 16 write bursts outstanding; `rready` and `bready` high while a burst of theirs is outstanding |
| `dof_axil_chk` | no ready, valid or `irq` high in reset; B and R valid held until ready with a stable payload; a write response only after both address and data were accepted; a read response only after its address; one write and one read at a time; responses only OKAY or SLVERR |

Every burst retiring exactly once is covered by the checker's outstanding counts (a read beat
or write response with nothing outstanding fails) and by `WAIT_IDLE`, which finds no burst
outstanding once the design reports idle.
