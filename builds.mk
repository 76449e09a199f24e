# Shipped builds: parameter overrides for pyr_top, as -G options
#
# Every build here is linted, elaborated and run at the top level.

BUILDS := default t1b4 t2b8 t6b16 t8b32 noskip noshare

BUILD_default :=

# Builds that carry line, branch and user coverage under make coverage. The
# default build covers the wide paths and the fill against two writes, and
# t1b4 the two-beat reads, write kills and ports carrying two classes.
COVERAGE_BUILDS := default t1b4

# one thread, 4 banks of 1R1W, two ports carrying two classes each
BUILD_t1b4 := -GTHREADS=1 -GPREGS=128 -GBANKS=4 -GREAD_PORTS=1 -GWRITE_PORTS=1 \
  -GISSUE_WIDTH=2 -GDATA_BITS=32 -GIQ_ENTRIES=16 -GIQ_THREAD_CAP=16 \
  -GPORT_CLASSES=6\'o53

# two threads, 8 banks of 2R2W, a multiply of latency 5
BUILD_t2b8 := -GTHREADS=2 -GPREGS=256 -GBANKS=8 -GREAD_PORTS=2 -GWRITE_PORTS=2 \
  -GISSUE_WIDTH=4 -GDATA_BITS=32 -GIQ_ENTRIES=32 -GIQ_THREAD_CAP=16 \
  -GLAT_MUL=5 -GLAT_LOAD=3 -GPORT_CLASSES=12\'o4311

# six threads, 16 banks of 3R2W, long latencies
BUILD_t6b16 := -GTHREADS=6 -GPREGS=512 -GBANKS=16 -GREAD_PORTS=3 -GWRITE_PORTS=2 \
  -GISSUE_WIDTH=6 -GIQ_ENTRIES=32 -GIQ_THREAD_CAP=8 \
  -GLAT_ALU=2 -GLAT_MUL=6 -GLAT_LOAD=6 -GPORT_CLASSES=18\'o442111

# eight threads, 32 banks of 2R1W
BUILD_t8b32 := -GTHREADS=8 -GBANKS=32 -GREAD_PORTS=2 -GWRITE_PORTS=1 \
  -GIQ_THREAD_CAP=16

BUILD_noskip := -GBYPASS_SKIP=0
# the default without read sharing, with a one-cycle multiply on its own port
BUILD_noshare := -GREAD_SHARE=0 -GLAT_MUL=1

# proof build for SymbiYosys: 2 banks, 8-entry queue, and the shortest guard
# wait with enough kills that its progress bound (47) is within reach
BUILD_proof := -GTHREADS=2 -GPREGS=128 -GBANKS=2 -GREAD_PORTS=1 -GWRITE_PORTS=1 \
  -GISSUE_WIDTH=2 -GDATA_BITS=32 -GIQ_ENTRIES=8 -GIQ_THREAD_CAP=8 \
  -GPORT_CLASSES=6\'o53 -GGUARD_WAIT=16 -GGUARD_KILLS=9

# Rename engine builds: parameter overrides for pyr_rename, as -G options
#
# Every build here is linted, elaborated and run at the top level.

REN_BUILDS := ren_default ren_t1w2 ren_t8a16 ren_c1 ren_t6w3

BUILD_ren_default :=

# Rename builds that carry line, branch and user coverage under make coverage.
# The default build covers the recovery of four threads and the release lane
# grant, and ren_t1w2 a single thread, a narrow group and ROB id wrap.
REN_COVERAGE_BUILDS := ren_default ren_t1w2

# one thread, width 2, 128 registers
BUILD_ren_t1w2 := -GTHREADS=1 -GPREGS=128 -GWIDTH=2 -GROB_BITS=6 -GCKPTS=4 -GWR_LANES=5

# eight threads of 16 registers, width 4, 16 checkpoints
BUILD_ren_t8a16 := -GTHREADS=8 -GAREGS=16 -GWIDTH=4 -GROB_BITS=7 -GCKPTS=16 -GWR_LANES=9

# one checkpoint per thread, 64 registers, width 6, the longest ROB ids
BUILD_ren_c1 := -GTHREADS=2 -GAREGS=64 -GPREGS=256 -GWIDTH=6 -GROB_BITS=9 -GCKPTS=1 \
  -GWR_LANES=13

# six threads of 12 registers, width 3, the shortest ROB ids, one written lane
BUILD_ren_t6w3 := -GTHREADS=6 -GAREGS=12 -GPREGS=128 -GWIDTH=3 -GROB_BITS=4 -GCKPTS=2 \
  -GWR_LANES=1

# proof build for SymbiYosys
BUILD_ren_proof := -GTHREADS=2 -GAREGS=8 -GPREGS=32 -GWIDTH=2 -GROB_BITS=4 -GCKPTS=2 \
  -GWR_LANES=2

# Integration build: parameter overrides for pyr_int_top, in which the rename
# engine drives the register file, as -G options. It is run at the top level.
BUILD_int_default :=
