// Gate-level build configuration

`verilator_config

// Expose the nets that the harness reads by name
public_flat_rd -module "emb_cioq" -var "issue_valid"
public_flat_rd -module "emb_cioq" -var "issue_xfer"
public_flat_rd -module "emb_cioq" -var "issue_mcast"
public_flat_rd -module "emb_cioq" -var "flush_start"
public_flat_rd -module "emb_cioq" -var "output_flush_start"
