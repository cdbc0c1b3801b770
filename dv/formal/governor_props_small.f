+define+FZ_SMALL
-f dv/governor/governor.f
dv/formal/fz_governor_props.sv
