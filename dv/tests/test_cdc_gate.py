import test_cdc
from test_cdc import test_unit_bank_and_link  # noqa: F401

# Synthesis keeps the compensator as a module, but flattens the generate
# block into one escaped instance name, so the bench looks it up whole.
test_cdc.UNIT_PATH = ("gen_cdc.u_cdc",)
