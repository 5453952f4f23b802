ppl_fop_pkg.sv
ppl_fop_intake.sv
ppl_fop_queue.sv
ppl_fop_place.sv
ppl_fop_issue.sv
ppl_fop_status.sv
ppl_fop_chan.sv
ppl_fop_router.sv
ppl_fop.sv
