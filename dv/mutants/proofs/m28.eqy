# the line is in simulation-only checks, which the SYNTHESIS define leaves out
# of both designs. Induction runs first, because the reliability shift
# register forms one partition that it proves at once and reachability does not.
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
