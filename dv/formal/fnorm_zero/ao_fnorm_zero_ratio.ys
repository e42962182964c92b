# =============================================================================
# ao_fnorm_zero_ratio.ys : ratio unit ignores the exponent of a zero normalize
# =============================================================================
# Run from the repository root. Both sides read the RTL normalize through
# ao_fnorm_free.sv, so that their net names match, and on the free side every
# normalize gives a zero result a free exponent each cycle. FLOOR is held
# above zero, as the register block keeps it (task floor).

# -----------------------------------------------------------------------------
# Both sides at the pnr size, four lanes
# -----------------------------------------------------------------------------
read_verilog -sv -Irtl/include rtl/ao_fnorm.v
rename ao_fnorm ao_fnorm_core
read_verilog -sv -Irtl/include dv/formal/fnorm_zero/ao_fnorm_free.sv rtl/ao_fmul.v rtl/ao_recip.v rtl/ao_recip_seed_rom.v rtl/ao_ratio.v dv/formal/fnorm_zero/ao_ratio_floor.v
hierarchy -top ao_ratio_floor
proc
flatten
setundef -undriven -anyseq
prep -top ao_ratio_floor
memory_map
async2sync
opt_clean
splitnets -format _ w:u_ratio.fml_pipe* w:u_ratio.fml_late
rename -top gold
design -stash gold

read_verilog -sv -Irtl/include rtl/ao_fnorm.v
rename ao_fnorm ao_fnorm_core
read_verilog -DAO_FNORM_FREE -sv -Irtl/include dv/formal/fnorm_zero/ao_fnorm_free.sv rtl/ao_fmul.v rtl/ao_recip.v rtl/ao_recip_seed_rom.v rtl/ao_ratio.v dv/formal/fnorm_zero/ao_ratio_floor.v
hierarchy -top ao_ratio_floor
proc
flatten
setundef -undriven -anyseq
prep -top ao_ratio_floor
memory_map
async2sync
opt_clean
splitnets -format _ w:u_ratio.fml_pipe* w:u_ratio.fml_late
rename -top gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# -----------------------------------------------------------------------------
# Exponents of the normalize results, which differ by construction
# -----------------------------------------------------------------------------
# The product exponents, the alignment distance and the exponent bits (25 to
# 34) of the mult times length pipe follow them.
rename -hide */w:u_ratio.u_norm_*.exp_s1 */w:u_ratio.u_norm_*.fn_exp */w:u_ratio.u_norm_*.core_exp
rename -hide */w:u_ratio.fml_exp */w:u_ratio.sum_exp */w:u_ratio.addn_exp
rename -hide */w:u_ratio.u_mul_*.fm_a_exp */w:u_ratio.u_mul_prod.fm_b_exp
rename -hide */w:u_ratio.u_mul_*.exp_sum_s1 */w:u_ratio.u_mul_*.exp_carry_s1
rename -hide */w:u_ratio.exp_diff */w:u_ratio.align_dist */w:u_ratio.align_s7
rename -hide */w:u_ratio.fml_pipe*_25 */w:u_ratio.fml_pipe*_26 */w:u_ratio.fml_pipe*_27 */w:u_ratio.fml_pipe*_28 */w:u_ratio.fml_pipe*_29
rename -hide */w:u_ratio.fml_pipe*_30 */w:u_ratio.fml_pipe*_31 */w:u_ratio.fml_pipe*_32 */w:u_ratio.fml_pipe*_33 */w:u_ratio.fml_pipe*_34
rename -hide */w:u_ratio.fml_late_25 */w:u_ratio.fml_late_26 */w:u_ratio.fml_late_27 */w:u_ratio.fml_late_28 */w:u_ratio.fml_late_29
rename -hide */w:u_ratio.fml_late_30 */w:u_ratio.fml_late_31 */w:u_ratio.fml_late_32 */w:u_ratio.fml_late_33 */w:u_ratio.fml_late_34

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
# Nets proved equal are merged, and the multipliers and the reciprocal, whose
# inputs are then shared, become free signals that both sides see alike. The
# exponent pipe needs an induction over 24 cycles, which runs on what is left.
equiv_make gold gate equiv
hierarchy -top equiv
setattr -set keep 1 t:$equiv
equiv_simple -seq 2
equiv_remove
opt_clean
cutpoint t:$mul w:u_ratio.rcp_mant w:u_ratio.rcp_exp
opt_clean
equiv_induct -seq 4
equiv_remove
opt_clean
equiv_induct -seq 24
equiv_status -assert
