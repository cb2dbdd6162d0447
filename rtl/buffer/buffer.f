rtl/buffer/tnd_buffer_pkg.sv
rtl/buffer/tnd_page_prefetch.sv
rtl/buffer/tnd_link_queues.sv
rtl/buffer/tnd_page_alloc.sv
rtl/buffer/tnd_buffer_port.sv
rtl/buffer/tnd_buffer_scrub.sv
rtl/buffer/tnd_job_events.sv
rtl/buffer/tnd_job_merge.sv
rtl/buffer/tnd_job_manager.sv
rtl/buffer/tnd_drop_runs.sv
rtl/buffer/tnd_order_dispatch.sv
rtl/buffer/tnd_job_watchdog.sv
rtl/buffer/tnd_order_queue.sv
rtl/buffer/tnd_burst_buffer.sv
