import re


def parse_localparams(path):
    """Scalar and array localparams of a generated package, as ints and int lists."""
    text = path.read_text()
    scalars = {
        name: int(value)
        for name, value in re.findall(r"localparam int unsigned (\w+) = (\d+);", text)
    }
    arrays = {}
    for name, body in re.findall(r"localparam logic(?: \[[^\]]+\])? (\w+)\[[^=]+= '\{(.*?)\n  \};",
                                 text, re.S):
        arrays[name] = [int(value) for value in re.findall(r"\d+'d(\d+)", body)]
    return scalars, arrays
