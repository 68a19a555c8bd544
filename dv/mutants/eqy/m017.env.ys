# Return stack inputs in the first cycle after reset
# The m017 and m018 proofs assume that no S3 operation, redirect, override, flush or retire reaches
# ol_ras in the first cycle after a reset. This script shows it on the whole unmutated design. The
# reset is held low, so that every register with a reset shows its reset value, while every other
# register, every memory read and every input of ol_bpu is left free. rst_ni reaches no logic but
# the resets, so this is the state of the first cycle after a reset, and more.

read_slang --ignore-assertions -f gold.f --top ol_bpu
hierarchy -top ol_bpu
proc
flatten
async2sync

# Keep the input cone of the checked pins up to the registers and memories
# A cell left out only frees its output, so a pass on the cone is a pass on the whole design.
select -set pins w:u_ras.s3_valid_i w:u_ras.backend_valid_i w:u_ras.decode_valid_i w:u_ras.retire_valid_i w:u_ras.flush_i w:u_ras.ovr_s4_i
select -set cone @pins %ci*:-$dff,$mem_v2,$memrd,$memrd_v2

# Check the valid bits, bit 101 being the valid field of ol_flush_t
sat -seq 1 -set rst_ni 0 -prove u_ras.s3_valid_i 0 -prove u_ras.backend_valid_i 0 -prove u_ras.decode_valid_i 0 -prove u_ras.retire_valid_i 0 -prove u_ras.flush_i[101] 0 -prove u_ras.ovr_s4_i[101] 0 -verify @cone
