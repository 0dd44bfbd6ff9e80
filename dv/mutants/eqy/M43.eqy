# =============================================================================
# M43.eqy : pulse output with an all-ones default
# =============================================================================

# Every field of the pulse is assigned after the default, so the two designs
# differ only before optimization. SAT proves the small partitions, and the
# job table partitions, too large for it, fall to PDR, whose structural
# hashing merges the identical logic.
[strategy sat]
use sat
depth 5
timeout 10

[strategy pdr]
use sby
engine abc pdr
