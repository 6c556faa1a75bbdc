`verilator_config
// Engine steps that the bit-true model follows in lockstep
public_flat_rd -module "tmo_dpd" -var "eng_cf_we"
public_flat_rd -module "tmo_dpd" -var "eng_push_req"
public_flat_rd -module "tmo_adp" -var "lms_cap_arm"
