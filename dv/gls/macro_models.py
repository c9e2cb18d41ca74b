#!/usr/bin/env python3
"""Gate-level simulation models of the ASAP7 macros: one module per black-box stub of
syn/macros, same name and ports, on stf_gls_ram_sp or stf_gls_ram_rf. Writes them to
the folder given (make gls: build/gls/macros)."""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
ONE_PORT = {"clk": "i_clk", "ce_in": "i_ce", "we_in": "i_we", "addr_in": "i_addr",
            "wd_in": "i_wdata", "rd_out": "o_rdata"}
REGFILE = {"rclk": "i_rclk", "ren_in": "i_re", "raddr_in": "i_raddr",
           "rdata_out": "o_rdata", "wclk": "i_wclk", "wen_in": "i_we",
           "waddr_in": "i_waddr", "wdata_in": "i_wdata", "wmask_in": "i_wmask"}
PORT_RE = re.compile(r"^\s*(input|output)\s+logic\s*(\[\s*(\d+)\s*:\s*0\s*\])?\s*(\w+)", re.M)


def model(stub):
    text = stub.read_text()
    name = re.search(r"^module\s+(\w+)", text, re.M).group(1)
    ports = {p: (d, int(msb) + 1 if msb else 1) for d, _, msb, p in PORT_RE.findall(text)}
    depth, width = (int(x) for x in re.search(r"_(\d+)x(\d+)$", name).groups())
    pins = ONE_PORT if "clk" in ports else REGFILE
    if set(ports) != set(pins):
        sys.exit(f"macro_models: {stub}: ports {sorted(ports)} are not a known macro's")
    addr = ports["addr_in" if pins is ONE_PORT else "raddr_in"][1]
    data = ports["rd_out" if pins is ONE_PORT else "rdata_out"][1]
    if 2 ** addr != depth or data != width:
        sys.exit(f"macro_models: {stub}: ports do not match {depth} x {width}")
    body = re.search(r"^module.*?^endmodule", text, re.M | re.S).group(0)
    body = body[:body.rindex("endmodule")]
    lines = [f"// {name} for gate-level simulation (written by dv/gls/macro_models.py from",
             f"// syn/macros/{stub.name}).", "", body.rstrip() + "", ""]
    model_name = "stf_gls_ram_sp" if pins is ONE_PORT else "stf_gls_ram_rf"
    lines.append(f"  {model_name} #(")
    lines.append(f"      .DEPTH({depth}),")
    lines.append(f"      .WIDTH({width})")
    lines.append("  ) u_model (")
    conns = [f"      .{pins[p]}({p})" for p in ports]
    lines.append(",\n".join(conns))
    lines += ["  );", "", "endmodule", ""]
    return name, "\n".join(lines)


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: macro_models.py <out dir>")
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    stubs = sorted((ROOT / "syn/macros").glob("*.sv"))
    if not stubs:
        sys.exit("macro_models: no stubs in syn/macros")
    for stub in stubs:
        name, text = model(stub)
        (out / f"{name}.sv").write_text(text)
    print(f"macro_models: {len(stubs)} models in {out}")


if __name__ == "__main__":
    main()
