"""Macros of a C header, evaluated as unsigned integer expressions."""

import re

TOKEN = re.compile(r"\s*(?:(0[xX][0-9a-fA-F]+|\d+)[uUlL]*|([A-Za-z_]\w*)"
                   r"|(<<|>>|<=|>=|==|!=|&&|\|\||[-+*/%&|^~!<>?:(),]))")
DEFINE = re.compile(r"^\s*#\s*define\s+([A-Za-z_]\w*)(\(([^)]*)\))?\s*(.*)$")
# Arithmetic is done on 64 bits, and a cast to unsigned keeps 32
MASK = (1 << 64) - 1
UNSIGNED = 0xFFFFFFFF

# Binding power of the binary operators, as in C
BINARY = {
    "*": 13, "/": 13, "%": 13,
    "+": 12, "-": 12,
    "<<": 11, ">>": 11,
    "<": 10, "<=": 10, ">": 10, ">=": 10,
    "==": 9, "!=": 9,
    "&": 8, "^": 7, "|": 6, "&&": 5, "||": 4,
}
CASTS = {"unsigned", "int", "uint32_t", "long"}


class HeaderError(Exception):
    pass


def tokenize(text):
    tokens = []
    position = 0
    text = text.rstrip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match or match.end() == position:
            raise HeaderError(f"cannot read {text[position:]!r}")
        number, name, operator = match.groups()
        if number is not None:
            tokens.append(("num", int(number, 0)))
        elif name is not None:
            tokens.append(("name", name))
        else:
            tokens.append(("op", operator))
        position = match.end()
    return tokens


class Header:
    """The object-like and function-like macros of a header."""

    def __init__(self, text):
        self.macros = {}
        lines = text.replace("\\\n", " ").splitlines()
        for line in lines:
            line = re.sub(r"/\*.*?\*/", "", line)
            match = DEFINE.match(line)
            if not match:
                continue
            name, _, params, body = match.groups()
            if not body.strip():
                continue
            arguments = None if params is None else [p.strip() for p in params.split(",") if p.strip()]
            self.macros[name] = (arguments, tokenize(body))

    @classmethod
    def read(cls, path):
        with open(path) as handle:
            return cls(handle.read())

    def names(self, prefix=""):
        return sorted(name for name, (args, _) in self.macros.items() if args is None and name.startswith(prefix))

    def value(self, name, *args):
        """Value of a macro, called with arguments if it takes them."""
        params, body = self.macros[name]
        if (params is None and args) or (params is not None and len(params) != len(args)):
            raise HeaderError(f"{name} takes {params}, given {args}")
        bindings = dict(zip(params or [], [("num", int(a) & MASK) for a in args]))
        tokens = [bindings.get(value, (kind, value)) if kind == "name" else (kind, value) for kind, value in body]
        return self._evaluate(tokens)

    def __getattr__(self, name):
        if name.startswith("ETQ_") and name in self.macros:
            params, _ = self.macros[name]
            if params is None:
                return self.value(name)
            return lambda *args: self.value(name, *args)
        raise AttributeError(name)

    def _evaluate(self, tokens):
        parser = _Parser(tokens, self)
        value = parser.expression(0)
        if parser.position != len(tokens):
            raise HeaderError(f"trailing tokens {tokens[parser.position:]}")
        return value & MASK


class _Parser:
    def __init__(self, tokens, header):
        self.tokens = tokens
        self.position = 0
        self.header = header

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else (None, None)

    def take(self, expected=None):
        token = self.peek()
        if expected is not None and token != ("op", expected):
            raise HeaderError(f"expected {expected!r}, found {token}")
        self.position += 1
        return token

    def expression(self, floor):
        left = self.unary()
        while True:
            kind, value = self.peek()
            if kind != "op":
                return left
            if value == "?" and floor <= 3:
                self.take()
                middle = self.expression(0)
                self.take(":")
                right = self.expression(3)
                left = middle if left else right
                continue
            power = BINARY.get(value)
            if power is None or power < floor:
                return left
            self.take()
            right = self.expression(power + 1)
            left = _apply(value, left, right)

    def unary(self):
        kind, value = self.take()
        if kind == "num":
            return value
        if kind == "name":
            if self.peek() == ("op", "("):
                self.take("(")
                args = []
                if self.peek() != ("op", ")"):
                    args.append(self.expression(0))
                    while self.peek() == ("op", ","):
                        self.take(",")
                        args.append(self.expression(0))
                self.take(")")
                return self.header.value(value, *args)
            if value not in self.header.macros:
                raise HeaderError(f"unknown name {value}")
            return self.header.value(value)
        if value == "(":
            following = self.peek()
            if following[0] == "name" and following[1] in CASTS:
                self.take()
                self.take(")")
                return self.unary() & UNSIGNED
            inner = self.expression(0)
            self.take(")")
            return inner
        if value == "-":
            return -self.unary() & MASK
        if value == "+":
            return self.unary()
        if value == "~":
            return ~self.unary() & MASK
        if value == "!":
            return int(not self.unary())
        raise HeaderError(f"unexpected {value!r}")


def _apply(operator, left, right):
    if operator == "*":
        return left * right & MASK
    if operator == "/":
        return left // right
    if operator == "%":
        return left % right
    if operator == "+":
        return left + right & MASK
    if operator == "-":
        return left - right & MASK
    if operator == "<<":
        return left << right & MASK
    if operator == ">>":
        return left >> right
    if operator == "&":
        return left & right
    if operator == "^":
        return left ^ right
    if operator == "|":
        return left | right
    if operator == "&&":
        return int(bool(left) and bool(right))
    if operator == "||":
        return int(bool(left) or bool(right))
    return int({"<": left < right, "<=": left <= right, ">": left > right, ">=": left >= right,
                "==": left == right, "!=": left != right}[operator])
