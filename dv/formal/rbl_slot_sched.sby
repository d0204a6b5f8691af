# =============================================================================
# rbl_slot_sched.sby : slot scheduler ordering, ownership and progress
# =============================================================================
#
# Both tasks are unbounded proofs by property-directed reachability at
# STAGE_COUNT 4 and SLOT_COUNT 4, the configuration of both decoders.
#
# safety    Ordering, exclusive ownership and no word lost or duplicated,
#           with the unit latencies left free.
# progress  Every word frees its slot within 28 cycles of its first beat
#           (27 fails) when each unit is done within 4 cycles of its start
#           and i_out_slot_free is never low for more than 3 cycles in a row.
#
# Run from this folder:
#   sby -f --prefix ../../build/formal/rbl_slot_sched rbl_slot_sched.sby

[tasks]
safety
progress

[options]
mode prove

[engines]
abc pdr

[script]
safety:   read_slang -D SYNTHESIS --top rbl_slot_sched_formal -G STAGE_COUNT=4 -G SLOT_COUNT=4 rbl_slot_sched.sv rbl_slot_sched_formal.sv
progress: read_slang -D SYNTHESIS --top rbl_slot_sched_formal -G STAGE_COUNT=4 -G SLOT_COUNT=4 -G STAGE_LIMIT=4 -G FREE_GAP=3 -G WORD_LIMIT=28 rbl_slot_sched.sv rbl_slot_sched_formal.sv
prep -top rbl_slot_sched_formal

[files]
../../rtl/rbl_slot_sched.sv
rbl_slot_sched_formal.sv
