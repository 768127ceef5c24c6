Verification results
====================

Raasay-PF is verified by unit testbenches of its hardest units, a top-level C++ testbench that
works from the specification alone with its own reference model, SymbiYosys proofs of the
properties that simulation reaches least easily, planted faults, and line, branch and cover-point
coverage. ``.ci/run`` runs ``make lint``, ``make elab``, ``make formal``, ``make test``,
``make coverage`` and ``make mutants`` in that order. The figures here name the commit they were
measured on.

CI run time
-----------

CI must finish within 120 minutes and should take about half an hour, on a machine that may
have only two cores and has 24 GiB. ``.ci/run`` sets every job count from the cores and the free
memory:

- ``make test`` starts at most one job per 3 GiB free, and never more than the cores. ``JOBS``,
  the compile jobs of the top and the default of other make runs, follows the same rule in the
  ``Makefile``. The top-level runs (``TOP_JOBS``) take every core, because one run is small.
- ``make coverage`` is one merge, run alone.
- ``make mutants`` runs ``MUTANT_JOBS`` jobs, one per core, and places them by their peak
  memory itself (see Planted faults). Each planted fault's copy removes its build folder once its
  tests end. A fresh clone held 5.0 GiB after ``.ci/run`` on 3d64190, so CI needs about that much
  free disk.

Every Verilated build goes through ccache (``build/ccache``, installed by ``.ci/run``). A planted
fault's copy hits it for the simulator's run-time library only. The simulator flattens the design
into one class, whose header every file of the model includes, so one changed line of RTL changes
every file. No test, seed or check was dropped to save time, and coverage is still counted in the
runs of ``make test``.

We measured the peak resident memory of each large job as the sum over its process group,
sampled every half second, which counts shared pages once per process and so errs high.
``dv/mutants/budget.tsv`` rounds it up to the next 0.1 GiB. The machine had eight cores and
24 GiB and other engineers' builds kept it busy, so the CPU times are the better guide. The unit
jobs were measured by ``make mutants`` pinned to two cores (``taskset -c 0,1``,
``MUTANT_JOBS=2``) on a copy of bc8bd21 with the crossbar testbench of 476840f, on their
unchanged copies. Together they took 597 s of CPU.

.. list-table::
   :header-rows: 1

   * - job (make target)
     - peak memory
     - CPU
   * - crossbar testbench before 476840f, build with ``-j 2`` (``test-slice-xbar``)
     - 2.6 GiB in Verilator, then 9.7 GiB in C++
     - 114 s and 695 s
   * - crossbar testbench, build and three seeds with coverage (``test-slice-xbar``)
     - 1.3 GiB
     - 86 s
   * - ``test-atm-unit``, build and every seed without coverage (``make mutants``)
     - 1.02 GiB
     - 51 s
   * - ``test-dir-slice``, build and every seed without coverage (``make mutants``)
     - 2.71 GiB
     - 151 s
   * - ``test-fabric-port``, build and every seed without coverage (``make mutants``)
     - 0.58 GiB
     - 28 s
   * - ``test-fence-engine``, build and every seed without coverage (``make mutants``)
     - 1.03 GiB
     - 50 s
   * - ``test-line-buffer``, build and every seed without coverage (``make mutants``)
     - 0.53 GiB
     - 17 s
   * - ``test-ras``, build and every seed without coverage (``make mutants``)
     - 0.49 GiB
     - 19 s
   * - ``test-recall-engine``, build and every seed without coverage (``make mutants``)
     - 0.73 GiB
     - 51 s
   * - ``test-regs``, build and every seed without coverage (``make mutants``)
     - 0.53 GiB
     - 21 s
   * - ``test-req-tracker``, build and every seed without coverage (``make mutants``)
     - 1.01 GiB
     - 137 s
   * - ``test-slice-xbar``, build and every seed without coverage (``make mutants``)
     - 1.20 GiB
     - 53 s
   * - ``test-snoop-engine``, build and every seed without coverage (``make mutants``)
     - 0.46 GiB
     - 19 s
   * - top-level build with coverage, ``JOBS=2`` (``build/top/Vrpf_top``)
     - 4.6 GiB, 2.2 GiB in each C++ job
     - 939 s
   * - one top-level run (``random_all``, seed 1, which failed after 16,841 cycles on bc8bd21)
     - 0.04 GiB
     - 10 s
   * - proof of M13, M26, M27 (``make mutants``)
     - 1.3 GiB, 0.8 GiB, 0.8 GiB
     - 38 s, 128 s, 107 s
   * - proof of M16, M33 (``make mutants``)
     - 5.2 GiB, 6.2 GiB
     - 114 s, 165 s

The crossbar testbench's build was most of the planted-fault step's time. Its test sequence
called the per-cycle models at every step, and the simulator inlines a task at each call, so the
testbench came to 336 MB of C++. One process now runs the models at each clock edge, the sequence
waits for an event that it fires before the edge's nonblocking updates, and the C++ is 17 MB. On
the crossbar RTL before its atomic codes changed, the old and the new testbench printed the same
cycle, check and event counts for seeds 1 to 3.

The last full ``.ci/run``, on eight cores, failed only ``make mutants``. M01, M05 and M11 ran into
the 1,800 s wall-clock limit while their crossbar testbench built, and the kernel killed the proof
of M16 when memory ran out. The time-out had ended only the ``make`` of each test, and its
compilers went on beside the proofs.

``.ci/run`` on a fresh clone of 4d1f58f with an empty ``HOME``, pinned to two cores
(``taskset -c 0,1``, so ``nproc`` gave 2) on the eight-core machine with nothing else running,
passed every step in 2,603 s: lint 39 s, elab 5 s, formal 103 s (16 tasks proved), test 1,397 s
(22 targets, all 221 top-level runs passing), coverage 53 s and mutants 1,001 s (50 of 50: 38 rows
and the 12 tests' unchanged runs, taken from ``make test``, six proofs holding, and M37 waived).
On 3d64190 the same run on eight cores, beside a top-level seed sweep on two cores, passed every
step in 1,087 s, and on 61b97b5, with the fix of the snoop outcome S under a recall and its test,
in 1,022 s on eight cores with nothing else running (lint 31 s, elab 5 s, formal 64 s, test 547 s,
coverage 50 s, mutants 322 s). Release 1.1's runs on 5b22d9a took 1,500 s on eight cores, beside layout runs,
and 3,113 s on two.

Before these changes we ran ``make mutants`` three times, beside other engineers' builds:

- Pinned to two cores, on a copy of bc8bd21 with the crossbar testbench of 476840f, before M24's
  proof was reduced and before the longest jobs started first, it passed all 42 rows and tests
  in 1,530 s (2,972 s of CPU: 597 s for the unchanged copies, 751 s for the 31 faults, 1,624 s
  for the proofs).
- Pinned to two cores, on 31e0277, it took 1,107 s (2,137 s of CPU: 652 s for the unchanged
  copies, 659 s for the faults, 826 s for the proofs). ``test-recall-engine`` failed seed 2 on
  the unchanged design there (traffic not drained), so the recall engine's five rows were not
  run and the step failed.
- On 31e0277 without pinning, where ``JOBS`` came to 4 from the 12.7 GiB then free, it took
  426 s with the same result.

In CI the unchanged copies come from ``make test``, which leaves about 1,600 s of CPU for the
31 rows of those commits, the recall engine's included, or about 14 minutes on two cores. The
seven rows added since in the atomic unit were not run here.

Planted faults
--------------

The deliberate test bugs of ``dv/mutants/mutants.tsv`` number 37 across eleven unit folders, and
``make mutants`` runs every row in CI. A fault counts as caught only when its test fails at run
time, a check or the testbench's cycle watchdog, and the same test passes on the unchanged
design. A row names the line its fault was drawn at. When edits move the code, the fault goes to
the nearest line with the same text, and the report gives that line. A build error or a
wall-clock time-out (1,800 s for a test's build and run) is no kill.

Each fault's copy builds and runs only the test its row names. The unchanged design's pass is
taken from ``make test`` when it passed the test after the last change to ``Makefile``,
``rtl/``, ``dv/`` and ``tools/``, and otherwise from an unchanged copy built and run first. The
``make test`` build counts coverage and the copies do not, which changes no check.

``dv/mutants/run.py`` runs every test and proof in a process group of its own and ends the whole
group on a time-out, so no compiler, simulator or prover outlives its job. It starts the longest
job first, but only when the peaks of the running jobs and its own, from
``dv/mutants/budget.tsv``, fit in the memory that was free at its start less 1.5 GiB, and in what
is free at that moment. A proof can therefore run beside the tests, never beside builds that
would exhaust the memory. Each run writes every job's time and peak to ``build/mutants/jobs.tsv``
and the table for ``budget.tsv`` to ``build/mutants/budget.tsv``.

Five faults are listed as equivalent to the original design in
``dv/mutants/proved.tsv``, each with its reason and its proof script in ``dv/mutants/equiv``: M13
in the snoop engine, M16 in the line buffer, M26 and M27 in the recall engine and M33 in the
atomic unit. Each gives a loop one pass past the end of its array. The proof of M16 covers
reads of existing lines only, because every line id a unit holds comes from an allocation. Row
M24, a fault of the recall engine's command decode, left the table with its proof when its line
went in 5018268, which merged the decode's two set flags into one. M37 is waived as
equivalent by reading, with its reason in ``dv/mutants/waivers.tsv``, and no proof was run for it.
In the ``.ci/run`` on 5b22d9a the tests of M13 and M16 failed on their faulty copies as well, so
both count as caught there, and their proofs still ran and held.
M03 is caught by the snoop engine testbench's own checks from cycle 12, long before its cycle
watchdog.

The crossbar testbench catches M01 and M11 in the first cycles after reset, by the RTL's own
assertions (``read_wait_keeps_rsp`` of the egress and ``rpt_load_room`` of the snoop port). M05
stops a broken writeback from being taken while a line is held, which stalls the port. The
testbench now fails a flit that is offered to the crossbar and not taken for 1,000 cycles, which
reported that stall at cycle 2,020 of seed 1, where before only the next drain did at cycle
10,985. The longest wait of a passing seed is 110 cycles. Its cycle watchdog ends a run after
40,000 clock edges, over three times a passing seed.

The recall engine's proofs read the entry table, which holds the lines of M26 and M27. They take
every undefined value as 0 in both copies and hand the miter to ABC, while M13, M16 and M33 use
the sat of Yosys with undefined values. ``make mutants`` proves the listed survivors again, so a
proof older than the RTL is never accepted. With undefined values the sat of Yosys needed about
6 GB on the whole recall engine and was killed when the shared machine ran out of memory, which
is why the recall engine's proofs take them as 0.

Formal proofs
-------------

``make formal`` proves each property set of ``dv/formal`` with SymbiYosys, one task per set and size,
and prints a summary (``build/formal/summary.txt``) that fails on any task whose verdict is not PASS,
a time-out or a tool error included. The proofs read copies of the RTL without their concurrent
assertions, which the proof front end does not take. Each property is written twice, as a
one-expression assertion for the proof and as concurrent SVA, and every set has a random driver
that runs both forms in the simulator (commands in ``tools/``). The equivalence proofs of the
planted faults run in ``make mutants`` (see Planted faults).

.. list-table::
   :header-rows: 1

   * - set
     - properties
     - sizes
     - proof
   * - ``fifo``
     - against a queue model: count, ready and valid, pop data in push order (nothing lost, duplicated or reordered)
     - ``rpf_fifo`` 4 bits wide, depth 3 and 4
     - k-induction, k = 4
   * - ``rr_arb``
     - a request held is served before the arbiter has granted others N times
     - ``rpf_rr_arb``, N = 3, 4, 5
     - k-induction, k = 4
   * - ``secded``
     - every data word decodes clean, every single-bit error is corrected, every double-bit error is flagged and not corrected
     - 64 and 31 data bits, as the directory uses them
     - exhaustive, combinational
   * - ``rcl_slots``
     - no recall entry handed out twice, the free-entry ring names exactly the free entries, a slice with no entry always has its slot
     - the recall engine's 16 entries and four slices
     - bounded, 6 steps from reset (ABC ``bmc3``)
   * - ``dir_arb``
     - a request held at the directory slice arbiter is served within the limit (0 counts as 1) plus 13 cycles, while at most eight snoops arrive once a source starves
     - ``rpf_dir_arb``, every ``STARVE_LIMIT`` from 0 to 255
     - k-induction, k = 4
   * - ``dir_decide``
     - a snoop is answered from the directory, and answered I, only when no slice can hold the granule and no atomic line or claim holds its data; a forwarded snoop goes to the slice as the snoop the fabric sent (SnpShared, SnpUnique or SnpCleanInvalid); a forwarded snoop reports U, or a lost state, wherever the hit way, an uncorrectable way, a quarantined miss or a recall entry says the slice may hold the granule U, so its answer gets a data line; a snoop lookup writes nothing; a writeback check that completes with a sound way holding the granule and no recall entry on it leaves the granule I, whether it found U or S; a snoop outcome writes what the slice keeps and never raises the state; a granule's row state drops only at a snoop outcome, a writeback or Evict check of that granule, a recall release, or when the whole way goes to a recall entry with its states; a completion writes the granted state; recall commands that clear a granule of a recall entry come only from snoop and recall outcomes and writeback and Evict checks
     - ``rpf_dir_decide`` as built (8 ways, 32 granules a region), every input
     - exhaustive, combinational
   * - ``fence``
     - a completing fence is the oldest open fence of its stream and was admitted; a release completes only when no epoch of its stream up to the one it closed has a write outstanding
     - ``rpf_fence_engine`` with 5-bit counters and two sources of performed writes (16 streams, 8 epochs, rings of four and eight ports as built)
     - k-induction, k = 1
   * - ``trk_chains``
     - every granule in use has exactly one head, each link points to a busy entry of its granule and every entry reaches the head, no two entries share a predecessor and the tail flag marks the entry without a successor; an admission finds its entry free and a free leaves from the head of an entry that was admitted (each request leaves once, none lost or duplicated); a slice request leaves with no older slice request of its granule in the tracker
     - the admission unit and four ``rpf_trk_entry`` instances, linked as the tracker links them, the entries' other inputs free
     - k-induction, k = 2, and a cover run of 12 steps
   * - ``trk_issue``
     - at most one entry is loaded in a cycle and never with the bypass; an entry is loaded only while it asks and is neither vetoed nor dropped; an open register loads an entry whenever one asks that is not dropped, unless a veto empties it; the bypass is taken exactly when no requester is left after the drop; the output register and its accepts hold what a model register holds; an entry that keeps asking and is neither vetoed nor dropped is loaded before others are loaded N times
     - ``rpf_trk_issue`` with 3-bit payloads, N = 4, 5, 8
     - k-induction, k = 3


A bounded proof holds only for the steps it names. The 6 steps of ``rcl_slots`` reach all 16
entries in use and, at the last step, a released entry handed out again, but no later state. The
same proof to 7 steps passed in 208 s of CPU against 18 s, and a run to 24 steps had not finished
step 7 after 26 minutes. The induction of ``fifo``, ``rr_arb`` and ``dir_arb`` is strengthened
with invariants on the units' own registers (the FIFO's entries against the model, the
arbiter's mask shape, the directory arbiter's wait counters and age order), which the summary
counts as assertions like the others. The ``dir_arb`` bound is the limit plus 13: eight snoops and
one grant to each of the five other sources that waited longer. Its random driver measured a
longest wait of 13 cycles past the limit.

The ``dir_decide`` proof takes the lookup as the view builds it: at most one hit way, which is
valid, and each way's state of the granule and other-granule flag read from the way's own
states. A slice answers a snoop with I or S. The decision does not see which snoop an outcome
belongs to, so that the granule is I after SnpUnique or SnpCleanInvalid rests on the slice
answering those with I, which this proof does not cover. A completion writes the granted state
over the row, so a slice asking for less than it holds would lower it. The proof leaves that case
to the slices. The unit's own assertions are left out of this proof, because they hold
only in the slice's context: on free inputs, a writeback check of a granule that the atomic unit
holds and whose writeback is already claimed gives an atomic and a tracker command together.
They are concurrent assertions, checked at clock edges after reset for valid operations, and
they still run in the simulator, where the random driver keeps to that context.

The ``fence`` proof models the crossbar's stamps: a write takes its stream's current epoch, a fence
the next sequence number, a release closes the current epoch, at most one fence of a stream opens
in a cycle and at most four are open. A fence is admitted once after it opens, a performed write
was counted, and the counters stay in range, which the write block keeps in the design but this
proof assumes. The induction is strengthened with the engine's counters, ring heads and slots
against the model, the open fences filling the ring from its head, the open releases having
closed the epochs just below the current one, and only those epochs and the current one holding
writes.

The ``trk_chains`` proof takes the chain logic out of the tracker: the admission unit and four
entries, with the predecessor and replacement strobes wired as in the tracker. Every other input
of an entry is free, so an entry can reach its free in any order and cycle, and the proof rests
only on the free being taken at the head. Claimed writebacks go ahead of the head by design, so
the order property covers slice requests only, read from an age matrix that the wrapper keeps.
The induction is strengthened with the admission unit's busy count against the entries, the age
matrix following the chain, and the tail being the youngest slice request of its granule. The
``cover`` task reaches a slice request leaving ahead of two younger ones and a writeback taking the
place of a head that leaves in the same cycle. The random driver turns off the entries' own
assertions and the admission's duplicate check, which the free inputs break.

The ``trk_issue`` proof covers the choice of every output register of the tracker, which chooses
twice so that a late drop stays off the choice, and therefore does not use the proved
``rpf_rr_arb``. It assumes what the tracker keeps, at most one requester dropped in a cycle. A veto
or drop of a waiting entry restarts its count, so the bound holds for an entry that is neither
vetoed nor dropped while it waits. The induction is strengthened with the mask shape, the ring
distance from each waiting entry to the last entry chosen, and the register's index against the
model. The tracker builds the block with 64 entries and the proof stops at 8, because the
induction of a 16-entry task had not finished after 15 minutes and was stopped. The random driver
uses five entries and reached the bound of four loads of others.

Seven deliberate test bugs in the issue block, each applied to a scratch copy and never
committed, made the ``trk_issue`` n4 and n5 proofs fail or end undecided, and a bounded run of 12
steps from reset found a counterexample for each: the rotation keeping its last winner first, the
drop ignored, the veto ignored, the second winner taken from the lowest requester, the payload
always of the first winner, a load while the register is full, and the mask never returning to
entry 0. With the strengthening taken out, the bounded run caught the first through the waiting
bound alone. Of the random driver's twins, only the rotation and the ignored drop were run, and
both failed.

Six deliberate test bugs, each applied to a scratch copy and never committed, made the
``trk_chains-n4`` induction fail, and a bounded run from reset found a counterexample for each:
the order property reading the age matrix the wrong way round, an admission linking behind a
tail that leaves in the same cycle, a claimed writeback never marked as the tail, an entry
dropping the replacement of its leaving predecessor, an entry leaving when it is not the head,
and slice requests admitted into the entry kept for claimed writebacks. The random driver's
concurrent twins caught the second, fourth and fifth as well.

The two new tasks took these process times in ``make formal``, on an eight-core machine that other
builds kept busy. The whole of ``make -j3 formal`` took 365 s and 393 s of CPU there in two runs,
with all eleven tasks proved and every random driver passing. With the two ``trk_chains`` tasks
added, one run of ``make -j3 formal`` on a shared machine took 438 s of CPU and 258 s of wall time,
with all thirteen tasks proved and every random driver passing. The ``trk_chains`` rows come from
that run. With the three ``trk_issue`` tasks added, one run of ``make formal`` without ``-j`` on
the shared machine took 438 s of wall time and about 340 s of CPU, with all sixteen tasks proved
and every random driver passing. The ``trk_issue`` rows come from that run.

.. list-table::
   :header-rows: 1

   * - task
     - process time
   * - ``dir_decide-all``
     - 3 s
   * - ``fence-small``
     - 156 s to 189 s in three runs
   * - ``trk_chains-n4``
     - 5 s
   * - ``trk_chains-cover``
     - 6 s
   * - ``trk_issue-n4``
     - under 1 s
   * - ``trk_issue-n5``
     - under 1 s
   * - ``trk_issue-n8``
     - 6 s

Coverage
--------

Coverage is measured by ``make coverage`` over the counts that the builds of ``make test`` write,
on the files of ``rtl/rpf.f``, against the requirements' 90% of lines and of branches. The last
run, in the ``.ci/run`` on 61b97b5, merged the counts of every unit run and all 222 top-level runs
and measured 99.3% of lines (4,919 of 4,953) and 99.0% of branches (1,641 of 1,658). The
12 rows of ``dv/cov/exclusions.tsv`` take out 110 lines, each with its reason. Of the 177 cover
points of the test plan, the float unit testbench's operand classes included, 176 were hit, and
the last is waived with its reason in ``dv/cov/cover_waivers.tsv``. ``c_snoop_supersedes_writeback`` is no longer reached since
writeback checks wait behind a forwarded snoop of their granule, and we believe it unreachable,
which is not proved. The figures per file are printed by the target and written to
``build/cov/report.txt``, and the lines and branches that no run reached to
``build/cov/missed.txt``.
