# =============================================================================
# ao_fnorm_zero_sens.ys : sens sweep datapath ignores the exponent of zero
# =============================================================================
# Run from the repository root. Both sides read the RTL normalize through
# ao_fnorm_free.sv, so that their net names match. On the free side the
# accumulator normalize gives a zero result a free exponent each cycle, and
# a zero SENS_SCALE arrives with a free exponent (ao_sweep_sens_free.sv). The sweep feeds its SENS_SCALE normalize
# to these datapaths only.

# -----------------------------------------------------------------------------
# Both sides
# -----------------------------------------------------------------------------
read_verilog -sv -Irtl/include rtl/ao_fnorm.v
rename ao_fnorm ao_fnorm_core
read_verilog -sv -Irtl/include dv/formal/fnorm_zero/ao_fnorm_free.sv rtl/ao_fmul.v rtl/ao_recip.v rtl/ao_recip_seed_rom.v rtl/ao_sweep_sens.v dv/formal/fnorm_zero/ao_sweep_sens_free.sv
hierarchy -top ao_sweep_sens_free
proc
flatten
setundef -undriven -anyseq
prep -top ao_sweep_sens_free
memory_map
async2sync
opt_clean
rename -top gold
design -stash gold

read_verilog -sv -Irtl/include rtl/ao_fnorm.v
rename ao_fnorm ao_fnorm_core
read_verilog -DAO_FNORM_FREE -sv -Irtl/include dv/formal/fnorm_zero/ao_fnorm_free.sv rtl/ao_fmul.v rtl/ao_recip.v rtl/ao_recip_seed_rom.v rtl/ao_sweep_sens.v dv/formal/fnorm_zero/ao_sweep_sens_free.sv
chparam -set FREE 1 ao_sweep_sens_free
hierarchy -top ao_sweep_sens_free
proc
flatten
setundef -undriven -anyseq
prep -top ao_sweep_sens_free
memory_map
async2sync
opt_clean
rename -top gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# -----------------------------------------------------------------------------
# Exponents that differ by construction
# -----------------------------------------------------------------------------
rename -hide */w:scale_exp */w:free_exp */w:u_sens.sen_scale_exp
rename -hide */w:u_sens.u_norm_acc.exp_s1 */w:u_sens.u_norm_acc.fn_exp */w:u_sens.u_norm_acc.core_exp
rename -hide */w:u_sens.acc_exp */w:u_sens.rcp_exp */w:u_sens.u_recip.*exp*
rename -hide */w:u_sens.u_mul_scale.fm_a_exp */w:u_sens.u_mul_scale.fm_b_exp
rename -hide */w:u_sens.u_mul_scale.exp_sum_s1 */w:u_sens.u_mul_scale.exp_carry_s1

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
# Nets proved equal are merged, and the multipliers, whose inputs are then
# shared, become free signals that both sides see alike. The reciprocal's
# exponent pipe needs an induction over 18 cycles.
equiv_make gold gate equiv
hierarchy -top equiv
setattr -set keep 1 t:$equiv
equiv_simple -seq 2
equiv_remove
opt_clean
cutpoint t:$mul
opt_clean
equiv_induct -seq 4
equiv_remove
opt_clean
equiv_induct -seq 18
equiv_status -assert
