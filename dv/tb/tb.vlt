`verilator_config

// ram model arrays reachable from the testbench for error injection
public_flat_rw -module "fakeram*" -var "mem"
public_flat_rw -module "fakeregfile*" -var "mem"
public_flat_rw -module "tnd_spram" -var "mem"
public_flat_rw -module "tnd_rf2p" -var "mem"
public_flat_rw -module "tnd_seq_ctx_c" -var "mem"


// triplicated register copies, for upset injection
public_flat_rw -module "tnd_tmr_copy" -var "q_r"

// flop queue entries, for error injection in the queues
public_flat_rw -module "tnd_fifo" -var "mem"
public_flat_rw -module "tnd_siso" -var "mem"
