# =============================================================================
# M02.eqy : side-lobe three-way maximum with a strict first compare
# =============================================================================

[strategy sat]
use sat
depth 5
