`verilator_config

// The egress isolation tests force beats onto the crossbar's output. Forcing from the
// testbench keeps the RTL free of test switches.
forceable -module "emb_cioq" -var "egress_beat"
