# Every register of the two copies is compared but the record ends, which the view
# shows for the records from the MAC pointer up to the write pointer. The GHASH units
# are cut out, and both copies read the same hashes from inputs of the view. Their
# inputs are functions of the failed flag and the inputs of the unit, which are
# compared. The records and the other data registers that no reset sets start from
# the same value in both copies. Induction over 4 steps.
[options]
mode prove
depth 4
skip 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top rd2d_crypt_rx_check_view --blackboxed-module rd2d_crypt_ghash gold/rd2d_pkg.sv gold/rd2d_crypt_pkg.sv gold/rd2d_crypt_field_pkg.sv gold/rd2d_crypt_gfmul.sv gold/rd2d_crypt_ghash.sv gold/rd2d_crypt_rx_check.sv rd2d_crypt_rx_check_view.sv
prep -top rd2d_crypt_rx_check_view
flatten
delete t:rd2d_crypt_ghash
expose -input w:u_check.ghash w:u_check.ghash_valid
memory_map
opt_clean
expose -dff w:* w:*end_seq_r* %x:+[Q,D] %d
rename rd2d_crypt_rx_check_view gold
design -stash gold
read_slang -DSYNTHESIS --top rd2d_crypt_rx_check_view --blackboxed-module rd2d_crypt_ghash rtl/rd2d_pkg.sv rtl/rd2d_crypt_pkg.sv rtl/rd2d_crypt_field_pkg.sv rtl/rd2d_crypt_gfmul.sv rtl/rd2d_crypt_ghash.sv rtl/rd2d_crypt_rx_check.sv rd2d_crypt_rx_check_view.sv
prep -top rd2d_crypt_rx_check_view
flatten
delete t:rd2d_crypt_ghash
expose -input w:u_check.ghash w:u_check.ghash_valid
memory_map
opt_clean
expose -dff w:* w:*end_seq_r* %x:+[Q,D] %d
rename rd2d_crypt_rx_check_view gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold/rd2d_pkg.sv gold/rd2d_pkg.sv
gold/rd2d_crypt_pkg.sv gold/rd2d_crypt_pkg.sv
gold/rd2d_crypt_field_pkg.sv gold/rd2d_crypt_field_pkg.sv
gold/rd2d_crypt_gfmul.sv gold/rd2d_crypt_gfmul.sv
gold/rd2d_crypt_ghash.sv gold/rd2d_crypt_ghash.sv
gold/rd2d_crypt_rx_check.sv gold/rd2d_crypt_rx_check.sv
rtl/rd2d_pkg.sv rtl/rd2d_pkg.sv
rtl/rd2d_crypt_pkg.sv rtl/rd2d_crypt_pkg.sv
rtl/rd2d_crypt_field_pkg.sv rtl/rd2d_crypt_field_pkg.sv
rtl/rd2d_crypt_gfmul.sv rtl/rd2d_crypt_gfmul.sv
rtl/rd2d_crypt_ghash.sv rtl/rd2d_crypt_ghash.sv
rtl/rd2d_crypt_rx_check.sv rtl/rd2d_crypt_rx_check.sv
dv/mutants/rd2d_crypt_rx_check_view.sv
