rtl/kyl_pkg.sv
rtl/kyl_ram_pkg.sv
rtl/kyl_fifo.sv
rtl/kyl_rx_slice.sv
rtl/kyl_ram_2p.sv
rtl/kyl_soft_pkg.sv
rtl/kyl_soft_rotate.sv
rtl/kyl_soft_cache.sv
rtl/kyl_soft_issue.sv
rtl/kyl_soft_post.sv
rtl/kyl_soft_check.sv
rtl/kyl_soft_qbuf.sv
rtl/kyl_soft_update.sv
rtl/kyl_soft_unload.sv
rtl/kyl_soft_ctx.sv
rtl/kyl_soft_core.sv
