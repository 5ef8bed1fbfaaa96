"""Settings that software writes for each format, as the specification's table gives them."""

from . import regs, sweep

FIELDS = ("grid", "r2", "mu_cma", "mu_rde", "mu_dd", "errsh_cma", "errsh_rde", "errsh_dd",
          "car_n", "favg", "zsh", "fhold_dd")

# fhold_dd sets FHOLD in the DD bank only, so F stays at the value reached in CMA
SETTINGS = {
    "qpsk": {"grid": 96, "r2": 18432, "mu_cma": 6, "mu_rde": 6, "mu_dd": 8, "errsh_cma": 12,
             "errsh_rde": 12, "errsh_dd": 0, "car_n": 7, "favg": 8, "zsh": 5, "fhold_dd": 0},
    "qam16": {"grid": 48, "r2": 30413, "mu_cma": 6, "mu_rde": 6, "mu_dd": 7, "errsh_cma": 12,
              "errsh_rde": 12, "errsh_dd": 0, "car_n": 7, "favg": 8, "zsh": 5, "fhold_dd": 1},
    "qam64": {"grid": 28, "r2": 45472, "mu_cma": 8, "mu_rde": 8, "mu_dd": 10, "errsh_cma": 12,
              "errsh_rde": 12, "errsh_dd": 0, "car_n": 7, "favg": 12, "zsh": 5, "fhold_dd": 0},
    "qam256": {"grid": 14, "r2": 46491, "mu_cma": 8, "mu_rde": 8, "mu_dd": 8, "errsh_cma": 12,
               "errsh_rde": 12, "errsh_dd": 0, "car_n": 5, "favg": 10, "zsh": 5, "fhold_dd": 1},
}


def banks(fmt, row=None):
    """CMA and DD banks of a row of settings."""
    row = dict(SETTINGS[fmt] if row is None else row)
    hold = row.pop("fhold_dd")
    cma = sweep.bank_for(fmt, "cma", **row)
    return cma, cma.with_(mode=regs.MODE_DD, fhold=hold)
