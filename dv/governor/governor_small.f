+define+FZ_SMALL
-f dv/governor/governor.f
