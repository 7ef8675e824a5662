"""Cycle model of olm_wstore, written from the weight store chapter of the documentation.

Cycle 0 is the first cycle after reset is released. A handshake "in cycle c" has valid and ready
both high in cycle c and takes effect at the end of that cycle.
"""

from collections import defaultdict

from wstore_types import UL_ROWS, NO_VER, ver_key

CM_PUBLISHED = 0
CM_TIMEOUT = 1


def slot_later(a, b):
    """True when slot a is later than slot b in serial-number arithmetic modulo 2^16."""
    d = (a - b) & 0xFFFF
    return 1 <= d < (1 << 15)


class Model:
    def __init__(self, num_group, num_slot):
        self.num_group = num_group
        self.num_slot = num_slot
        self.cover = defaultdict(int)
        self.reset()

    def reset(self):
        self.cycle = 0
        self.ver = [None] * self.num_group
        self.data = [None] * self.num_group
        self.used = 0
        self.free_prev = 0
        self.free_now = self.num_slot
        self.release_at = defaultdict(int)
        self.state = "idle"
        self.hdr = None
        self.rows = []
        self.hold_start = None
        self.pf = None
        self.expect = defaultdict(list)
        self.pos = None
        self.first = None
        self.snap = {}
        self.errors = []
        self.decisions = []
        self.pf_log = []

    # helpers
    def _err(self, msg):
        self.errors.append(f"cycle {self.cycle}: {msg}")

    def _busy(self, c):
        return self.pf is not None and self.pf["t"] + 1 <= c <= self.pf["t"] + UL_ROWS

    def _rule(self, c):
        """Release conditions of the held commit as seen by the decision in cycle c."""
        hdr = self.hdr
        g, n, d = hdr["group"], hdr["slot"], hdr["symbol"]
        pos, first = self.snap.get(c - 2, (None, None))
        cond_a = pos == (n, d) and first is not None and first >= g
        cond_b = pos is not None and (slot_later(pos[0], n) or (pos[0] == n and pos[1] > d))
        cur = self.ver[g]
        prev = ver_key(hdr["prev_ver"])
        cond_c = cur is None or prev is None or ver_key(cur) != prev
        return cond_a, cond_b, cond_c

    # one cycle
    def step(self, s):
        c = self.cycle
        busy = self._busy(c)
        last = busy and c == self.pf["t"] + UL_ROWS

        # ready signals
        exp_hdr_ready = c >= 1 and self.state == "idle" and self.free_prev > 0
        exp_row_ready = self.state == "rows" and not busy
        exp_pf_ready = c >= 1 and (not busy or last)
        for name, exp in (("cm_hdr_ready", exp_hdr_ready), ("cm_row_ready", exp_row_ready),
                          ("pf_req_ready", exp_pf_ready)):
            if bool(s[name]) != exp:
                self._err(f"{name} is {s[name]}, expected {int(exp)}")
        if s["cm_hdr_valid"] and not exp_hdr_ready and self.state == "idle" and c >= 1:
            self.cover["hdr_waits_for_slot"] += 1
        if s["cm_row_valid"] and self.state == "rows" and busy:
            self.cover["row_waits_for_read"] += 1

        # outputs due in this cycle
        self._check_outputs(c, s)

        hdr_fire = s["cm_hdr_valid"] and s["cm_hdr_ready"]
        row_fire = s["cm_row_valid"] and s["cm_row_ready"]
        pf_fire = s["pf_req_valid"] and s["pf_req_ready"]
        take = 0

        # decision on the held commit
        publish = None
        if self.state == "hold":
            cause = self._rule(c)
            release = any(cause)
            count = c - self.hold_start + 1
            timeout = s["hold_timeout"]
            if release:
                publish = self.hdr["group"]
                for name, hit in zip(("release_first", "release_past", "release_stale"), cause):
                    if hit:
                        self.cover[name] += 1
                if count > 1:
                    self.cover["held"] += 1
            elif timeout and count >= timeout:
                self.cover["timeout"] += 1
                self.release_at[c] += 1
                self.expect[c + 1].append(("done", CM_TIMEOUT))
                self.expect[c + 1].append(("timeout", self.hdr["group"]))
                self.decisions.append((c, "timeout", self.hdr["group"], None))
                self.state = "idle"

        # prefetch sees the tables before a publication in the same cycle
        if pf_fire:
            g = s["pf_req"]["group"]
            ver = self.ver[g]
            data = self.data[g]
            for r in range(UL_ROWS):
                self.expect[c + 2 + r].append(
                    ("row", g, ver, r, r == UL_ROWS - 1, data[r] if ver is not None else None))
            self.pf_log.append((c, g, ver))
            if ver is None:
                self.cover["pf_unpublished"] += 1
            if self.state == "rows" and self.hdr["group"] == g:
                self.cover["pf_during_rows"] += 1
            if self.state == "hold" and self.hdr["group"] == g:
                self.cover["pf_during_hold"] += 1
            if publish == g:
                self.cover["pf_in_publication_cycle"] += 1
            if any(e[0] == "pub" and e[1] == g for e in self.expect[c]):
                self.cover["pf_in_pub_valid_cycle"] += 1

        if publish is not None:
            g = publish
            new_ver = dict(self.hdr["ver"])
            if self.ver[g] is not None:
                held_by = None
                if pf_fire and s["pf_req"]["group"] == g:
                    held_by = c
                elif (self.pf is not None and self.pf["group"] == g and self.pf["ver"] is not None
                      and self.pf["t"] + 1 <= c <= self.pf["t"] + UL_ROWS - 1):
                    held_by = self.pf["t"]
                if held_by is None:
                    self.release_at[c] += 1
                else:
                    self.release_at[held_by + UL_ROWS] += 1
                    self.cover["old_slot_held"] += 1
            self.ver[g] = new_ver
            self.data[g] = list(self.rows)
            self.expect[c + 1].append(("pub", g, new_ver))
            self.expect[c + 1].append(("done", CM_PUBLISHED))
            self.decisions.append((c, "publish", g, new_ver))
            self.state = "idle"

        if pf_fire:
            self.pf = {"t": c, "group": self.pf_log[-1][1], "ver": self.pf_log[-1][2]}

        # commit
        if hdr_fire:
            if self.state != "idle":
                self._err("header accepted while a commit is in progress")
            self.state = "rows"
            self.hdr = s["cm_hdr"]
            self.rows = []
            take = 1
        if row_fire:
            row = s["cm_row"]
            r = len(self.rows)
            if row["row"] != r or row["last"] != (r == UL_ROWS - 1):
                self._err(f"stimulus row {row['row']} out of order")
            self.rows.append(row["data"])
            if len(self.rows) == UL_ROWS:
                self.state = "hold"
                self.hold_start = c + 1

        # reader position
        if s["rd_valid"]:
            tag = s["rd_tag"]
            p = (tag["slot"], tag["symbol"])
            new_symbol = p != self.pos
            self.pos = p
            if tag["grp_first"]:
                self.first = tag["group"]
            elif new_symbol:
                self.first = None
        self.snap[c] = (self.pos, self.first)
        self.snap.pop(c - 4, None)

        # free slots
        self.used += take - self.release_at.pop(c, 0)
        if not 0 <= self.used <= self.num_slot:
            self._err(f"model slot count {self.used} out of range")
        self.free_prev = self.free_now
        self.free_now = self.num_slot - self.used
        self.expect.pop(c, None)
        self.cycle += 1

    def _check_outputs(self, c, s):
        due = self.expect.get(c, [])
        rows = [e for e in due if e[0] == "row"]
        pubs = [e for e in due if e[0] == "pub"]
        dones = [e for e in due if e[0] == "done"]
        timeouts = [e for e in due if e[0] == "timeout"]
        if bool(s["pf_row_valid"]) != bool(rows):
            self._err(f"pf_row_valid is {s['pf_row_valid']}, expected {int(bool(rows))}")
        elif rows:
            _, g, ver, r, last, data = rows[0]
            got = s["pf_row"]
            exp_ver = ver if ver is not None else NO_VER
            if (got["group"], got["row"], got["last"]) != (g, r, int(last)):
                self._err(f"pf_row group/row/last {got['group']}/{got['row']}/{got['last']}, "
                          f"expected {g}/{r}/{int(last)}")
            if got["ver"] != exp_ver:
                self._err(f"pf_row version {got['ver']}, expected {exp_ver}")
            if data is not None and got["data"] != data:
                self._err(f"pf_row data of group {g} row {r} differs")
        if bool(s["pub_valid"]) != bool(pubs):
            self._err(f"pub_valid is {s['pub_valid']}, expected {int(bool(pubs))}")
        elif pubs:
            _, g, ver = pubs[0]
            if s["pub"]["group"] != g or s["pub"]["ver"] != ver:
                self._err(f"pub {s['pub']}, expected group {g} version {ver}")
        if bool(s["cm_done_valid"]) != bool(dones):
            self._err(f"cm_done_valid is {s['cm_done_valid']}, expected {int(bool(dones))}")
        elif dones and s["cm_done_status"] != dones[0][1]:
            self._err(f"cm_done_status {s['cm_done_status']}, expected {dones[0][1]}")
        if bool(s["timeout_valid"]) != bool(timeouts):
            self._err(f"timeout_valid is {s['timeout_valid']}, expected {int(bool(timeouts))}")
        elif timeouts and s["timeout_group"] != timeouts[0][1]:
            self._err(f"timeout_group {s['timeout_group']}, expected {timeouts[0][1]}")

    def outstanding(self):
        return {c: e for c, e in self.expect.items() if e}
