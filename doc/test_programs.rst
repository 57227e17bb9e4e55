Top-level test programs
=======================

Every top-level test replays one program's Spike commit log in the backend
model of the testbench. The programs are built by ``dv/progs.mk`` from
``dv/tests/cases`` (hand-written C and assembly) and from the constrained-random
generator in ``dv/progen``. ``dv/scripts/commit_trace.py`` turns the Spike
log into the trace the backend replays, together with a file of committed
stores, and fails when a program retires more instructions than its limit
or a branch kernel runs fewer than 100,000 conditional branches.

Generator
---------

``tb_progen`` is a Verilator top that runs the classes of
``hf_progen_pkg`` once and writes one assembly file. Each construct of a
function body is an ``hf_progen_item`` whose kind, condition, bias, history
distance, trip count and straddle choice are randomized; everything else is
drawn with ``$urandom``. The writer knows the size of every instruction it
emits (16-bit forms are explicit, 32-bit forms are assembled under
``.option norvc`` and ``norelax``), so it can pad with compressed work until
the next 32-bit instruction crosses a window, line or page end.

==========================  ================================================
Register                    Use in generated code
==========================  ================================================
s2                          Linear congruential generator state
s3                          Outcomes of the biased branches, newest in bit 0
s4                          Generator multiplier
s5                          Outer pass count
s6, s7                      Loop counters of nesting levels 0 and 1
s8                          Recursion depth
s9                          Base of a 256-byte scratch buffer
s0, s1, a0 to a5, t3 to t6  Random data
t0 to t2, a5                Branch conditions and jump-table addresses
==========================  ================================================

Besides calls through ``ra``, a function calls short leaves through ``t0``
(``jal t0`` and a return by ``jr t0``) and through ``jalr ra, 0(ra)``, the
form that the specification counts as an indirect call. The recursion
function and a third of the other functions start a few parcels before a
page end, so that a prologue instruction crosses it, and
``commit_trace.py --min-page-straddles 1`` fails a generated program that
executes no instruction across a page end.

Calls go only from a function to a higher-numbered one, loops have a
constant or a data-dependent trip count of at most 9, and the main loop ends
once ``minstret`` reaches ``GEN_INSNS`` (20,000), so every program
terminates. Functions are generated from the last to the first, and a call
is left out when its callee's cost, multiplied by the trip counts of the
enclosing loops, passes 1,500 instructions.

Runtime
-------

Instructions are those retired by the program and cycles the testbench's
count to the end of the test; both are blank for a test stopped by an
assertion. Seconds are wall-clock times of single runs with
``make build/top/logs/<test>.log``, two at a time, on a shared 8-core machine
that was running other jobs, with the main branch merged. The 76 tests
took 1,121 seconds in two streams, about 9.5 minutes, before the Verilator
build and the unit tests. The three branch kernels take 1.2 of the 2.0
million cycles.

====================  ============  ==========  =======  =======
Test                  Instructions  Cycles      Seconds  Result
====================  ============  ==========  =======  =======
bare_loops                  18,652      12,691        4  pass
bare_loops_os               22,976      15,219        5  pass
bare_branchy                24,296      35,550       12  pass
bare_branchy_o1             26,987      36,175       12  pass
bare_dispatch                                            fail
bare_dispatch_os                                         fail
bare_recurse                 8,688       7,608        2  pass
bare_fp_amo                  2,470       2,438        1  pass
bare_rvc_edge                3,614       3,246        1  fail
bare_pages                   2,556       3,138        2  pass
bare_traps                   2,237       6,603        3  pass
sv39_loops                  18,652      12,561        4  pass
sv39_rvc_edge                3,614       3,294        1  fail
sv39_pages                   2,556       3,302        1  pass
sv48_branchy                24,296      35,567       11  pass
sv48_pages                   2,556       3,292        1  pass
sv39_super_dispatch                                   1  fail
stall_recurse                8,688       8,993        3  pass
inject_branchy              24,296      39,979       12  pass
inject_dispatch                                       1  fail
inject_sv39_rvc_edge         3,614       3,870        1  fail
reset_sv39_pages             2,556       4,530        1  pass
reset_bare_pages             2,556       3,190        1  pass
fence_branchy               24,296      35,958       12  pass
sfence_sv39_pages            2,556       3,433        3  pass
pflush_branchy              24,296      38,929       29  pass
axierr_pages                   124       1,533        1  pass
decerr_rvc_edge                288       1,509        1  pass
ptwpf_sv39_pages               122       1,566        1  pass
ptwaf_sv48_pages               122       1,577        1  pass
ptwnox_sv39_loops                1       1,190        1  pass
badpc_bare_loops            18,652      13,348       11  pass
badpc_sv39_loops            18,652      13,242       10  pass
rate_jchain8                 4,000       5,317           pass
rate_jchain128               4,096      15,005           pass
lat_ic_straddle             12,000       4,130           pass
lat_uc_straddle             12,000       4,156           pass
lat_uc_hit                  12,000       3,946           fail
ooo_branchy                 24,296      42,152       29  pass
ooo_sv39_dispatch                                     1  fail
rasovf_recurse               8,688       7,645        5  pass
decay_branchy_o1            26,987      35,292       23  fail
runoff_bare                    192       3,049           pass
runoff_sv39                    192       3,072           pass
runoff_sv48                    192       3,066           pass
badjump_sv48                                             fail
asid_sv39_branchy                                    23  fail
kernel_loops                18,652      12,596       10  fail
kernel_loops_os             22,976      15,138       11  fail
straddle_loop                                            fail
prefetch_off                36,864      54,437           pass
prefetch_on                 36,864      54,437           pass
bare_br_sort               571,041     485,274      325  pass
bare_br_interp             383,326     394,748      213  pass
bare_br_hash               515,653     319,328      193  pass
bare_lp_checksum            41,540      15,124       11  pass
bare_lp_matrix              35,942      12,682       10  pass
bare_lp_strscan             25,588      15,567       16  pass
kernel_lp_checksum          41,540      15,109       15  fail
kernel_lp_matrix            35,942      12,687       10  fail
kernel_lp_strscan           25,588      15,490       11  fail
bare_gen_3                                            2  fail
bare_gen_7                                            2  fail
bare_gen_11                                           1  fail
sv39_gen_7                                            1  fail
sv48_gen_11                                           2  fail
inject_gen_3                                          2  fail
stall_sv48_gen_7                                      1  fail
bare_loop_straddle          12,379      10,433        5  pass
bare_ras_deep               26,381      22,591       13  pass
bare_big_code               46,267      29,833       16  pass
bare_top_edge                2,017       1,955        1  pass
sv39_loop_straddle          12,379      10,415        6  pass
smc_fencei                  15,720       5,390        3  fail
smc_sv39_fencei                                       4  fail
smc_remap                                             2  fail
Total                    2,306,271   1,983,595     1121
====================  ============  ==========  =======  =======
