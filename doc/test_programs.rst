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

Calls go only from a function to a higher-numbered one, loops have a
constant or a data-dependent trip count of at most 9, and the main loop ends
once ``minstret`` reaches ``GEN_INSNS`` (20,000), so every program
terminates. Functions are generated from the last to the first, and a call
is left out when its callee's cost, multiplied by the trip counts of the
enclosing loops, passes 1,500 instructions.

Runtime
-------

Instructions are those retired by the program, cycles are the testbench's
count to the end of the test, and seconds are wall-clock times of single
runs with ``make build/top/logs/<test>.log``, two at a time, on a shared
8-core machine that was running other jobs. At about 2,300 cycles per
second on an idle core, the 1.8 million cycles take about 13 minutes of CPU
time, of which the three branch kernels take 9.

====================  ============  ==========  =======
Test                  Instructions  Cycles      Seconds
====================  ============  ==========  =======
bare_loops                  18,652      12,786       13
bare_loops_os               22,976      15,244       14
bare_branchy                24,296      35,304       40
bare_branchy_o1             26,987      36,099       47
bare_dispatch                9,986      11,618       12
bare_dispatch_os             9,255      12,264       14
bare_recurse                 8,688       7,835        8
bare_fp_amo                  2,470       2,437        3
bare_rvc_edge                3,614       3,242        3
bare_pages                   2,556       3,189        4
bare_traps                   2,237       6,642        7
sv39_loops                  18,652      12,756       16
sv39_rvc_edge                3,614       3,297        4
sv39_pages                   2,556       3,284        4
sv48_branchy                24,296      35,817       56
sv48_pages                   2,556       3,300        4
sv39_super_dispatch          9,986      11,429        7
stall_recurse                8,688       8,683        6
inject_branchy              24,296      39,685       26
inject_dispatch              9,986      13,642        8
inject_sv39_rvc_edge         3,614       3,939        2
reset_sv39_pages             2,556       4,591        2
reset_bare_pages             2,556       3,197        2
fence_branchy               24,296      35,898       24
sfence_sv39_pages            2,556       3,502        2
pflush_branchy              24,296      38,921       28
axierr_pages                   122       1,505        1
decerr_rvc_edge                288       1,504        1
ptwpf_sv39_pages               127       1,570        1
ptwaf_sv48_pages               127       1,610        1
ptwnox_sv39_loops                1       1,190        1
badpc_bare_loops            18,652      13,123        9
badpc_sv39_loops            18,652      13,329        9
rate_jchain8                 4,000       5,317        3
rate_jchain128               4,096      15,005        7
lat_ic_straddle             12,000       4,130        3
lat_uc_straddle             12,000       4,156        2
bare_br_sort               571,041     484,079      600
bare_br_interp             383,326     398,709  not timed
bare_br_hash               515,653     315,791      348
bare_lp_checksum            41,540      15,100       28
bare_lp_matrix              35,942      12,725       13
bare_lp_strscan             25,588      15,215       26
bare_gen_3                  20,566      14,960  not timed
bare_gen_7                  20,516      13,025  not timed
bare_gen_11                 21,161      13,044       12
sv39_gen_7                  20,516      13,088       12
sv48_gen_11                 21,161      13,145        9
bare_loop_straddle          12,379      10,441       11
bare_ras_deep               26,381      22,595       22
bare_big_code               46,267      29,833       12
bare_top_edge                2,017       1,949        3
sv39_loop_straddle          12,379      10,412       10
Total                    2,142,719   1,815,151
====================  ============  ==========  =======
