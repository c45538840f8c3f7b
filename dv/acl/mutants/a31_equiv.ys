# ============================================================================
# a31_equiv.ys
# Equivalence of the top with mutant A31 applied
# ============================================================================
# Run from the repository root with AKS_ROOT set. The intake's mask copies
# are renamed in the gate so that they stay unmatched, because the mutant
# also loads them on keys. Everything else is matched by name.

# ----------------------------------------------------------------------------
# Gold
# ----------------------------------------------------------------------------
read_slang -D FORMAL -D AKS_ASSERT_OFF -f rtl/acl/aks_acl.f --top aks_acl -G ENTRY_COUNT=8 -G BANK_COUNT=2
prep -top aks_acl
flatten
select -assert-count 16 t:$dlatch
simplemap t:$logic_and
formalff -declockgate
opt_clean
select -assert-none t:$dlatch
memory_map
async2sync
opt_clean
rename aks_acl gold
design -stash gold

# ----------------------------------------------------------------------------
# Gate
# ----------------------------------------------------------------------------
read_slang -D FORMAL -D AKS_ASSERT_OFF -f rtl/acl/aks_acl.f --top aks_acl -G ENTRY_COUNT=8 -G BANK_COUNT=2
prep -top aks_acl
flatten
select -assert-count 1 t:$logic_and a:src=*rtl/acl/aks_acl_intake.sv:177.11-177.44 %i
chtype -set $logic_or t:$logic_and a:src=*rtl/acl/aks_acl_intake.sv:177.11-177.44 %i
cd aks_acl
rename u_intake.g_bank_copy[0].mask_q gate_mask_copy_0
rename u_intake.g_bank_copy[1].mask_q gate_mask_copy_1
cd ..
select -assert-count 16 t:$dlatch
simplemap t:$logic_and
formalff -declockgate
opt_clean
select -assert-none t:$dlatch
memory_map
async2sync
opt_clean
rename aks_acl gate
design -stash gate

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
