[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc boolector
cover: smtbmc yices

[script]
read_slang tnd_pkg.sv tnd_buffer_pkg.sv tnd_tmr_copy.sv tnd_tmr_reg.sv secded_model.sv tnd_drop_runs.sv tnd_order_dispatch.sv tnd_job_watchdog.sv tnd_order_queue.sv order_queue_check.sv --top order_queue_check
prep -top order_queue_check

[files]
../../rtl/common/tnd_pkg.sv
../../rtl/buffer/tnd_buffer_pkg.sv
../../rtl/common/tnd_tmr_copy.sv
../../rtl/common/tnd_tmr_reg.sv
secded_model.sv
../../rtl/buffer/tnd_drop_runs.sv
../../rtl/buffer/tnd_order_dispatch.sv
../../rtl/buffer/tnd_job_watchdog.sv
../../rtl/buffer/tnd_order_queue.sv
order_queue_check.sv
