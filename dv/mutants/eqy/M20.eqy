# M20: one generate pass past the last mirror row in tbt_pair_lane_mirror. The pass names row
# NUM_ROWS of the slot flops, which the front end reports as an error by default, so it is read
# as a warning to let the mutated copy elaborate. The merge is the same source on both sides and
# is read as a black box, so only its inputs are compared.

[gold]
read_slang -f gold.f --top tbt_pair_lane_mirror --blackboxed-module tbt_pair_lane_merge -Wno-error=index-oob
prep -top tbt_pair_lane_mirror

[gate]
read_slang -f gate.f --top tbt_pair_lane_mirror --blackboxed-module tbt_pair_lane_merge -Wno-error=index-oob
prep -top tbt_pair_lane_mirror

# A few partitions for the slot flops of all rows, the outputs and the message's own leg, instead
# of one for each row, leg and bit
[collect *]
group g_mirror_row*
group mirror_*
group own_*
group row_s1

# Only the formal engines are used, because the SAT strategy proved flops with a changed next
# state or reset value equal. k-induction first, PDR where it does not conclude.
[strategy induction]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
depth 10
engine abc pdr
