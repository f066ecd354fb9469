# The multipliers are read as black boxes in both copies, because the fault
# lies outside them and the flattened unit has too many partitions to prove
# in reasonable time.
[gold]
read_slang --top rd2d_crypt_ghash --blackboxed-module rd2d_crypt_gfmul gold/rd2d_crypt_pkg.sv gold/rd2d_crypt_gfmul.sv gold/rd2d_crypt_ghash.sv
prep -top rd2d_crypt_ghash
flatten
opt_clean

[gate]
read_slang --top rd2d_crypt_ghash --blackboxed-module rd2d_crypt_gfmul rtl/rd2d_crypt_pkg.sv rtl/rd2d_crypt_gfmul.sv rtl/rd2d_crypt_ghash.sv
prep -top rd2d_crypt_ghash
flatten
opt_clean

# The fault runs the position loop over a seventeenth block, whose write falls
# outside the positions and is dropped.
[strategy simple]
use sat
depth 1
