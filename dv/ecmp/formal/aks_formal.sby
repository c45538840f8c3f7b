# ============================================================================
# aks_formal.sby
# Proofs of the activity unit and the bucket offset
# ============================================================================

[tasks]
activity_b1024 activity prove
offset_b1024   offset offset_b1024 prove
offset_b16384  offset offset_b16384 prove
cover_activity activity cover
cover_offset   offset offset_b16384 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover_activity: depth 12
cover_offset: depth 8
# Wall-clock limit, wide because make ci runs every proof beside the
# simulations and a cover that needs two minutes alone can take five
timeout 1200

[engines]
smtbmc --nomem bitwuzla

[script]
activity_b1024: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_ecmp_pkg.sv aks_ram_1r1w.sv aks_ecmp_activity.sv aks_fv_ecmp_activity.sv --top aks_fv_ecmp_activity -G BUCKET_COUNT=1024
cover_activity: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_ecmp_pkg.sv aks_ram_1r1w.sv aks_ecmp_activity.sv aks_fv_ecmp_activity.sv --top aks_fv_ecmp_activity -G BUCKET_COUNT=256
activity: prep -top aks_fv_ecmp_activity
offset_b1024: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_ecmp_pkg.sv aks_ram_1rw.sv aks_ecmp_group.sv aks_fv_ecmp_offset.sv --top aks_fv_ecmp_offset -G GROUP_COUNT=64 -G BUCKET_COUNT=1024
offset_b16384: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_ecmp_pkg.sv aks_ram_1rw.sv aks_ecmp_group.sv aks_fv_ecmp_offset.sv --top aks_fv_ecmp_offset -G GROUP_COUNT=64 -G BUCKET_COUNT=16384
offset: prep -top aks_fv_ecmp_offset

[files]
${AKS_ROOT}/rtl/common/aks_assert.svh
${AKS_ROOT}/rtl/ecmp/aks_ecmp_pkg.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/common/aks_ram_1rw.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_activity.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_group.sv
${AKS_ROOT}/dv/ecmp/formal/aks_fv_ecmp_activity.sv
${AKS_ROOT}/dv/ecmp/formal/aks_fv_ecmp_offset.sv
