"""Reference of the downlink switch rule and cycle model of olm_wstore_dl.

The rule follows the interface specification, section Downlink versions. The cycle model follows
the weight store document, section Downlink bank: an acc or occ presented in cycle c is decided
in cycle c + 1, acc before occ, and a commit lands in the cycle after its last row handshake,
after the acc and occ decided in that cycle.
"""

from collections import defaultdict

from wstore_types import ROWS

SYM_TIME_MOD = 14 * (1 << 16)
HALF = SYM_TIME_MOD // 2
RSP_LAT = 2
FETCH_LAT = 4


def sym_time(slot, symbol):
    return (14 * slot + symbol) % SYM_TIME_MOD


def at_or_after(t, u):
    """Symbol t is at or after symbol u."""
    return (t - u) % SYM_TIME_MOD < HALF


class Version:
    """One downlink version of a group, with its rows once a commit has loaded them."""

    def __init__(self, slot, symbol):
        self.tag = (slot, symbol)
        self.rows = None

    def activation(self, switch):
        return (sym_time(*self.tag) + switch) % SYM_TIME_MOD


class SwitchRule:
    """Current and pending version of every group, changed in port order."""

    def __init__(self, num_group):
        self.num_group = num_group
        self.reset()

    def reset(self):
        self.cur = [None] * self.num_group
        self.pend = [None] * self.num_group

    def acc(self, group, slot, symbol):
        """An SRS group is counted; returns True when it cancels a pending version."""
        cancelled = self.pend[group] is not None
        self.pend[group] = Version(slot, symbol)
        return cancelled

    def occ(self, group, slot, symbol, switch):
        """First beat of an occurrence; returns (promoted, required version or None)."""
        pend = self.pend[group]
        promoted = pend is not None and at_or_after(sym_time(slot, symbol), pend.activation(switch))
        if promoted:
            self.cur[group] = pend
            self.pend[group] = None
        return promoted, self.cur[group]

    def commit(self, group, slot, symbol, rows):
        """A commit's rows land; returns 'pending', 'current' or 'discard'."""
        tag = (slot, symbol)
        if self.pend[group] is not None and self.pend[group].tag == tag:
            self.pend[group].rows = rows
            return "pending"
        if self.cur[group] is not None and self.cur[group].tag == tag:
            self.cur[group].rows = rows
            return "current"
        return "discard"


class DlModel:
    def __init__(self, num_group, num_slot):
        self.num_group = num_group
        self.num_slot = num_slot
        self.cover = defaultdict(int)
        self.rule = SwitchRule(num_group)
        self.answers = []
        self.landed = []
        self.reset()

    def reset(self):
        self.cycle = 0
        self.rule.reset()
        self.state = "idle"
        self.hdr = None
        self.rows = []
        self.acc_in = None
        self.occ_in = None
        self.busy_until = -1
        self.fetch_end = -1
        self.fetch_group = None
        self.fetch_ver = None
        self.expect = defaultdict(list)
        self.errors = []

    def _err(self, msg):
        self.errors.append(f"cycle {self.cycle}: {msg}")

    def _reading(self, c):
        return self.busy_until - ROWS < c <= self.busy_until

    def step(self, s):
        c = self.cycle
        exp_hdr_ready = c >= 1 and self.state == "idle"
        exp_row_ready = self.state == "rows" and not self._reading(c)
        for name, exp in (("cm_hdr_ready", exp_hdr_ready), ("cm_row_ready", exp_row_ready)):
            if bool(s[name]) != exp:
                self._err(f"{name} is {s[name]}, expected {int(exp)}")
        if s["cm_row_valid"] and self.state == "rows" and self._reading(c):
            self.cover["row_waits_for_read"] += 1

        self._check_outputs(c, s)
        switch = s["dl_switch"]

        # decisions of this cycle: acc, then occ, then the landing commit
        acc = self.acc_in
        if acc is not None:
            cancelled = self.rule.acc(acc["group"], acc["slot"], acc["symbol"])
            self.expect[c + 1].append(("cancel", int(cancelled)))
            if cancelled:
                self.cover["cancel"] += 1
        else:
            self.expect[c + 1].append(("cancel", 0))
        occ = self.occ_in
        promoted = False
        if occ is not None:
            g = occ["group"]
            before = self.rule.cur[g]
            promoted, cur = self.rule.occ(g, occ["slot"], occ["symbol"], switch)
            hit = cur is not None and cur.rows is not None
            ver = ({"valid": 1, "slot": cur.tag[0], "symbol": cur.tag[1]} if cur is not None
                   else {"valid": 0, "slot": 0, "symbol": 0})
            self.expect[c + 1].append(("rsp", hit, ver))
            self.answers.append((c - 1, g, promoted, cur.tag if cur else None, hit))
            if promoted:
                self.cover["promote"] += 1
                if acc is not None and acc["group"] == g:
                    self.cover["acc_and_promote_same_group"] += 1
            if acc is not None and acc["group"] == g:
                self.cover["acc_and_occ_same_group"] += 1
            if occ["fetch"] and hit:
                if self._reading(c) or c <= self.fetch_end:
                    self._err("fetch started while another runs")
                for r in range(ROWS):
                    self.expect[c + 3 + r].append(("row", g, cur.tag[0], r, cur.rows[r]))
                self.busy_until = c + 1 + ROWS
                self.fetch_end = c + 1 + ROWS
                self.fetch_group = g
                self.fetch_ver = cur
                self.cover["fetch"] += 1
            elif occ["fetch"]:
                self.cover["fetch_missing"] += 1
            if promoted and before is not None and before.rows is not None \
                    and self.fetch_group == g and c <= self.fetch_end and before is self.fetch_ver:
                self.cover["fetched_slot_replaced"] += 1
        self.expect[c + 1].append(("promote", int(promoted)))

        if self.state == "land":
            g = self.hdr["group"]
            old_cur = self.rule.cur[g]
            route = self.rule.commit(g, self.hdr["slot"], self.hdr["symbol"], list(self.rows))
            self.landed.append((c, g, (self.hdr["slot"], self.hdr["symbol"]), route))
            self.cover[f"commit_{route}"] += 1
            if promoted and occ["group"] == g:
                self.cover["promote_meets_commit"] += 1
            if route == "current" and old_cur is self.fetch_ver and c <= self.fetch_end:
                self.cover["fetched_slot_replaced"] += 1
            self.expect[c + 1].append(("done",))
            self.state = "idle"

        # handshakes of this cycle
        if s["cm_hdr_valid"] and s["cm_hdr_ready"]:
            self.state = "rows"
            self.hdr = s["cm_hdr"]
            self.rows = []
        if s["cm_row_valid"] and s["cm_row_ready"]:
            row = s["cm_row"]
            if row["row"] != len(self.rows) or row["last"] != int(len(self.rows) == ROWS - 1):
                self._err(f"stimulus row {row['row']} out of order")
            self.rows.append(row["data"])
            if len(self.rows) == ROWS:
                self.state = "land"

        self.acc_in = s["acc"] if s["acc_valid"] else None
        self.occ_in = s["occ"] if s["occ_valid"] else None
        self.expect.pop(c, None)
        self.cycle += 1

    def _check_outputs(self, c, s):
        due = self.expect.get(c, [])
        kinds = defaultdict(list)
        for e in due:
            kinds[e[0]].append(e)
        rows = kinds["row"]
        if bool(s["pf_row_valid"]) != bool(rows):
            self._err(f"pf_row_valid is {s['pf_row_valid']}, expected {int(bool(rows))}")
        elif rows:
            _, g, ver_slot, r, data = rows[0]
            got = s["pf_row"]
            if (got["group"], got["row"], got["last"]) != (g, r, int(r == ROWS - 1)):
                self._err(f"pf_row group/row/last {got['group']}/{got['row']}/{got['last']}, "
                          f"expected {g}/{r}/{int(r == ROWS - 1)}")
            if got["ver"]["valid"] != 1 or got["ver"]["slot"] != ver_slot:
                self._err(f"pf_row version {got['ver']}, expected slot {ver_slot}")
            if got["data"] != data:
                self._err(f"pf_row data of group {g} row {r} differs")
        rsp = kinds["rsp"]
        if bool(s["occ_rsp_valid"]) != bool(rsp):
            self._err(f"occ_rsp_valid is {s['occ_rsp_valid']}, expected {int(bool(rsp))}")
        elif rsp:
            _, hit, ver = rsp[0]
            got = s["occ_rsp"]
            if got["hit"] != int(hit) or got["ver"] != ver:
                self._err(f"occ_rsp {got}, expected hit {int(hit)} version {ver}")
        for name in ("promote", "cancel"):
            exp = kinds[name][0][1] if kinds[name] else 0
            if s["sw_evt"][name] != exp:
                self._err(f"sw_evt.{name} is {s['sw_evt'][name]}, expected {exp}")
        done = kinds["done"]
        if bool(s["cm_done_valid"]) != bool(done):
            self._err(f"cm_done_valid is {s['cm_done_valid']}, expected {int(bool(done))}")
        elif done and s["cm_done_status"] != 0:
            self._err(f"cm_done_status {s['cm_done_status']}, expected 0")

    def outstanding(self):
        return {c: e for c, e in self.expect.items()
                if any(x[0] in ("row", "rsp", "done") or x[1] for x in e)}
