# M13: one generate pass past the end of the message window in tbt_msg_extract_frame.
# The pass indexes byte 64 of a 64-byte window, which the front end reports as an error by
# default, so it is read as a warning to let the mutated copy elaborate. The field mux is the same
# source on both sides and is read as a black box, so only its inputs are compared.

[gold]
read_slang -f gold.f --top tbt_msg_extract_frame --blackboxed-module tbt_msg_extract_decide -Wno-error=index-oob
prep -top tbt_msg_extract_frame

[gate]
read_slang -f gate.f --top tbt_msg_extract_frame --blackboxed-module tbt_msg_extract_decide -Wno-error=index-oob
prep -top tbt_msg_extract_frame

# One partition for each wide byte array, instead of one for each bit
[collect *]
group window_*
group lane_hits
group beat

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
