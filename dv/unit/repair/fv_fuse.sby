# Proof of the fuse controller's table and pin rules on both builds, of its busy-wait rules on
# the small build, and of its counts and USED rules on the small build and alone on the large
# build by 4-induction. The wait before a pulse is proved on both builds by 3-induction.

[tasks]
small
large
large_counts
small_due
large_due

[options]
mode prove
large_counts: depth 4
small_due: depth 3
large_due: depth 3

[engines]
small: abc pdr
large: abc pdr
large_counts: smtbmc yices
small_due: smtbmc yices
large_due: smtbmc yices

[script]
small: read_slang -I . -D FV_COUNTS -D FV_WAIT hb_fuse.v fv_fuse.sv --top fv_fuse
large: read_slang -I . hb_fuse.v fv_fuse.sv --top fv_fuse
large_counts: read_slang -I . -D FV_COUNTS -D FV_COUNTS_ONLY hb_fuse.v fv_fuse.sv --top fv_fuse
small_due: read_slang -I . -D FV_DUE -D FV_DUE_ONLY hb_fuse.v fv_fuse.sv --top fv_fuse
large_due: read_slang -I . -D FV_DUE -D FV_DUE_ONLY hb_fuse.v fv_fuse.sv --top fv_fuse
prep -top fv_fuse

[files]
../../../rtl/repair/hb_fuse.v
../../../rtl/include/hb_defs.vh
fv_fuse.sv
small: ../../../rtl/cfg/small/hb_cfg.vh
large: ../../../rtl/cfg/large/hb_cfg.vh
large_counts: ../../../rtl/cfg/large/hb_cfg.vh
small_due: ../../../rtl/cfg/small/hb_cfg.vh
large_due: ../../../rtl/cfg/large/hb_cfg.vh
