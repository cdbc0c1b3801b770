+define+FZ_SMALL
-f dv/regs/regs.f
