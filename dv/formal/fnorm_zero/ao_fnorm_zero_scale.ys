# =============================================================================
# ao_fnorm_zero_scale.ys : sens lane scale ignores the exponent of zero
# =============================================================================
# Run from the repository root. Both sides read the RTL normalize through
# ao_fnorm_free.sv, so that their net names match, and on the free side the
# normalize gives a zero result a free exponent each cycle.

# -----------------------------------------------------------------------------
# Both sides
# -----------------------------------------------------------------------------
read_verilog -sv -Irtl/include rtl/ao_fnorm.v
rename ao_fnorm ao_fnorm_core
read_verilog -sv -Irtl/include dv/formal/fnorm_zero/ao_fnorm_free.sv rtl/ao_setup_mul.v rtl/ao_lane_scale.v
hierarchy -top ao_lane_scale
proc
flatten
setundef -undriven -anyseq
prep -top ao_lane_scale
memory_map
async2sync
opt_clean
rename -top gold
design -stash gold

read_verilog -sv -Irtl/include rtl/ao_fnorm.v
rename ao_fnorm ao_fnorm_core
read_verilog -DAO_FNORM_FREE -sv -Irtl/include dv/formal/fnorm_zero/ao_fnorm_free.sv rtl/ao_setup_mul.v rtl/ao_lane_scale.v
hierarchy -top ao_lane_scale
proc
flatten
setundef -undriven -anyseq
prep -top ao_lane_scale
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
rename -hide */w:u_fnorm.exp_s1 */w:u_fnorm.fn_exp */w:u_fnorm.core_exp
rename -hide */w:fn_exp */w:scale_exp */w:scale_exp_neg

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
equiv_make gold gate equiv
hierarchy -top equiv
setattr -set keep 1 t:$equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
